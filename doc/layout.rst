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

You can stop the flow after global routing and read its congestion report before you start the detailed routing, which takes hours on the whole block. Call the flow's own ``grt`` target with the arguments that ``syn/synth.mk`` passes to it, then run ``make pnr``, which goes on from the last finished step.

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

These figures were measured with the SDC and the checks described above. The L1D and the home were timed by hand in ``sta`` on the netlist of ``make synth`` (``1_2_yosys.v``), before placement, with ideal clocks and no wire parasitics. The netlist of the L1D is of the RTL of commit ada61ed and that of the home of commit 4c9f512 (``make synth SYN_TOP=bb_home SYN_CORES=2``, 40 minutes). ``bb_fabric_port`` was laid out on its RTL of commit 9bb2919 to the final report by ``make pnr SYN_TOP=bb_fabric_port SYN_CORES=2`` (17 minutes), whose slacks are on the extracted parasitics.

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Figure
     - Result
     - Make target and stage
   * - paths from ``rst_ni`` to the outputs of the L1D, default arcs of OpenSTA
     - none found, constrained or unconstrained
     - ``make synth``, before placement
   * - worst setup slack from ``rst_ni`` through the reset synchronizer and the asynchronous clears to an output of the L1D, slow / fast corner
     - −92.64 / −34.19 ns, at ``l1d_core_req_ready_o``
     - ``make synth``, before placement
   * - worst hold slack of the same paths, slow / fast corner
     - +96.67 / +38.76 ns
     - ``make synth``, before placement
   * - ``bb_fabric_port``, worst setup slack, slow / fast corner
     - 3.082 / 4.221 ns
     - ``make pnr``, final report
   * - ``bb_fabric_port``, worst hold slack, slow / fast corner
     - 0.284 / 0.131 ns
     - ``make pnr``, final report
   * - ``bb_fabric_port``, worst hold slack at an output, slow / fast corner
     - 0.541 / 0.131 ns, at ``fab_unit_dat_o[4]`` / ``fab_home_srsp_o[84]``
     - ``make pnr``, final report
   * - ``bb_fabric_port``, worst setup and hold slack from ``rst_ni`` through the asynchronous clears to an output, slow corner / fast corner
     - 0.316 and 1.775 / 3.081 and 0.729 ns
     - ``make pnr``, final report
   * - ``bb_fabric_port``, router DRC violations, unrouted nets, max-slew and max-capacitance violations after routing
     - 0 each, every check of ``make pnr`` passed
     - ``make pnr``, final report
   * - ``bb_fabric_port``, max-fanout violations after routing, cells after the last timing repair
     - 1, 3,187 (2,640 with the earlier minimum output delay)
     - ``make pnr``, final report
   * - ``bb_home``, cells and area after synthesis, macros included
     - 387,611 cells, 6.20 mm²
     - ``make synth SYN_TOP=bb_home``
   * - ``bb_home``, input bits with the input delay of 8.75 ns
     - 1,233, every bit of ``l1d_home_*`` and ``io_home_*``
     - ``make synth SYN_TOP=bb_home``, before placement
   * - ``bb_home``, worst setup slack from the cache-port and I/O-port inputs, slow / fast corner
     - +0.514 / +2.397 ns, from ``l1d_home_link_up_i[2]`` into ``req_pending_q[2]`` of cache port 2, no endpoint failing
     - ``make synth SYN_TOP=bb_home``, before placement
   * - ``bb_home``, worst hold slack from the same inputs, fast corner
     - +0.521 ns
     - ``make synth SYN_TOP=bb_home``, before placement

The figures of the L1D before placement show that the reset paths to the outputs are checked, not whether they close. The last stage of the reset synchronizer (``u_reset_sync.sync_q[1]``, one ``sg13g2_dfrbpq_1``) drives 4,307 pins and 20.7 pF there, which takes 76.65 ns at the slow corner, and the clear of the output flop then sees a slew of about 100 ns. Placement buffers this net, so these figures say nothing of the slack after placement.

The worst path from a link input of the home passes 28 cells, half of them buffers of ABC, and takes 3.05 ns of the 3.56 ns that the input delay of 8.75 ns and the setup time of the flop leave. The floorplan removes the buffers of ABC, but placement adds wires and clock skew, so this margin is not yet known for the placed home.

In ``bb_fabric_port`` the minimum output delay of −0.5 ns is met by delay cells. The hold repair after the clock tree found 409 endpoints below its margin and inserted 481 delay cells, and the one after global routing added 47, so the unit has about a fifth more cells than with the earlier minimum output delay. The worst hold slack of the whole unit at the fast corner is that of an output. The reset path with the least setup slack ends at ``fab_pwr_busy_o``, a combinational output of the credit counters, and passes four of these delay cells, which the repair placed without seeing the reset path. In the block this output feeds ``bb_power_ctrl`` and the reset comes through the synchronizer, so the figure is that of the unit alone.

The whole L1D was then laid out with the current port budget on the RTL of commit 9bb2919 (``make pnr SYN_CORES=4``, second floorplan of ``syn/config.mk``). It finished global routing and was in detailed routing when these figures were written down, so it has no routed figures. The figures of the flow come from its reports of each step (worst of both corners), and the others from ``sta`` run by hand on ``4_cts.odb`` and ``5_1_grt.odb`` with the parasitics estimated from the placement.

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Figure
     - Result
     - Make target and stage
   * - cells and area after synthesis, macros included
     - 166,574 cells, 3.69 mm²
     - ``make pnr``, synthesis step
   * - worst setup slack and total negative slack after the clock tree and its timing repair, worst of both corners
     - −0.05 ns, −0.18 ns
     - ``make pnr``, ``4_cts_final.rpt``
   * - hold buffers inserted by the repair after the clock tree
     - 730
     - ``make pnr``, clock tree step
   * - worst setup slack, slow / fast corner
     - −0.110 / +4.866 ns
     - ``make pnr`` to the clock tree, then ``sta``
   * - worst hold slack, slow / fast corner
     - +0.222 / +0.195 ns
     - ``make pnr`` to the clock tree, then ``sta``
   * - worst hold slack at an output, slow / fast corner
     - +3.92 / +1.79 ns, at ``l1d_pwr_down_ready_o``
     - ``make pnr`` to the clock tree, then ``sta``
   * - worst setup slack from ``rst_ni`` through the asynchronous clears to an output, slow / fast corner
     - −8.53 / −0.95 ns, at ``l1d_core_req_ready_o``
     - ``make pnr`` to the clock tree, then ``sta``
   * - worst hold slack of the same paths, slow / fast corner
     - +7.87 / +3.29 ns, at ``l1d_core_rsp_valid_o``
     - ``make pnr`` to the clock tree, then ``sta``
   * - overflow of the global routing
     - none
     - ``make pnr``, global routing step
   * - worst setup slack and total negative slack at the end of global routing, worst of both corners
     - −0.34 ns, −23.3 ns
     - ``make pnr``, ``5_1_grt.json``
   * - worst hold slack at the end of global routing, worst of both corners
     - +0.16 ns
     - ``make pnr``, ``5_1_grt.json``
   * - max-slew, max-capacitance and max-fanout violations, cells, at the end of global routing
     - 3, 0 and 32, 111,902 cells
     - ``make pnr``, ``5_1_grt.json``
   * - failing setup endpoints at the slow corner after global routing, and the worst path
     - 41, from the read data of a tag to the enable of data bank 0 (−0.29 ns), then the replay queue's candidate register
     - ``make pnr`` to global routing, then ``sta``
   * - worst setup and hold slack of the reset paths to the outputs after global routing
     - unchanged from the clock tree
     - ``make pnr`` to global routing, then ``sta``
   * - worst setup slack from ``rst_ni`` to an output of the link (``l1d_home_*``) after global routing, slow / fast corner
     - −8.24 / −0.71 ns, at ``l1d_home_link_up_o``
     - ``make pnr`` to global routing, then ``sta``

The reset path to ``l1d_core_req_ready_o`` takes 13.53 ns after the input delay of 3.75 ns at the slow corner. Of that, 5.03 ns are eight delay cells that the hold repair put between ``rst_ni`` and the reset synchronizer to meet the removal check of its flops, 4.57 ns are the clear of the synchronizer and the six buffers of the reset net to the flop of the output, and 3.81 ns are the clear of that flop and the five buffers to the pin. The timing repair of the flow cannot see this path, because the clear arcs are off there. Removing the delay cells alone would leave about −3.5 ns. The path to ``l1d_home_link_up_o`` passes the same delay cells and twelve buffers of the reset net before the link-up flop of the fabric port.

Not run with the current port budget: the routing of the whole L1D, the placement and layout of the home, and the layout of every unit other than ``bb_fabric_port``.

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
     - running when these figures were written down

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

The figures below come from an earlier synthesis of the home, on its RTL before back-invalidation and the endpoint-reset handling were added, which was then placed by the flow's ``place`` target with the settings of ``syn/config.mk``. The clock tree was built without its timing repair, and the home has not been routed. The figures are of the slow corner on estimated wires. The run used the earlier constraints, with an input delay of 3.75 ns on the link inputs and a minimum output delay of 0.5 ns.

=============================================================== =========================================
Figure                                                          Result
=============================================================== =========================================
cells and area after synthesis, macros included                 343,125 cells, 5.67 mm² (169,917 of the cells are buffers of ABC, which the floorplan removes)
flip-flops                                                      26,345
worst setup slack after placement                               −7.77 ns, 7,367 of 27,505 data endpoints failing
worst hold slack after placement                                +0.12 ns
worst setup slack after the clock tree, without timing repair   −7.91 ns
=============================================================== =========================================

The worst paths after placement are these.

* The request table's admission, about 56 cells deep (−7.77 ns): the candidate check of 52 entries, the round-robin pick over them, the mux of the picked line and its compare with the 16 queued evictions and 24 ACK-wait entries.
* The ACK-wait allocation (−3.40 ns): an ACK matched against the slots' lines, then the count of free entries.
* The shared AMO ALU into every line-buffer bit of the slots (−2.82 ns).
* The memory read issue (−0.89 ns): the compare with the queued evictions, the round-robin pick and the AR address.
* The snoop filter's write path into the macros (−0.22 ns).

The admission must be split over two cycles before the home can meet 80 MHz. Note that the table grew by the four back-invalidation entries after this run.
