Bushbaby-L1D release 1.0
========================

Release 1.0 is the first release of Bushbaby-L1D. It has every feature listed in the README and no known data corruption or hang. This page says which checks were run for the release, on which design, and which were not run, and it explains the known issues. The figures are in the README under *Measured results*, and the layout figures in the *Bushbaby layout* guide.

The design of the release is the RTL of commit 75b253d. The commits after it change the documents only.

What was run
------------

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Command
     - Run on
     - Outcome
   * - ``.ci/run`` (``make lint``, ``make elab``, ``make test``, ``make coverage``, ``make formal``, ``make mutants``)
     - commit 75b253d, whose files other than the documents are those of the release, in a fresh clone with an empty ``HOME``
     - passed in 69 minutes of wall time on a loaded 8-core machine: lint and elaboration clean on the three builds, 318 tests and 5 gating comparisons passed with none known, line and branch coverage 99.8% and 99.2%, every proof passed (the MSHR file bounded to depth 24), 29 mutants killed and m027 waived
   * - ``make model``
     - commit eee1c26, whose models and ``model`` recipe are those of the release
     - no error and every cover hit in all four runs: the protocol model (1,275 states) and the pipeline model with two accesses (275,550 states), three with a load last (2,503,418 states) and three with a store last (2,469,430 states)
   * - ``make soak``
     - commit 75b253d
     - 750 passed, 0 failed (the three soaks before this release's snoop fix also gave 750 passed, 0 failed)
   * - ``make synth`` and ``make gates``
     - commit 75b253d
     - 165,417 cells and 3.68 mm² after synthesis. The netlist passed the smoke test (204 checks) and the reset check from X (44 passed, 0 failed)
   * - ``make pnr SYN_TOP=<unit>`` for each unit of the block
     - ``bb_snoop_ctrl`` on commit 75b253d, the other units on commit 4e3524d, whose RTL of those units is that of the release, with the flow scripts of the release
     - ``bb_fabric_port``, ``bb_power_ctrl``, ``bb_victim_buffer`` and ``bb_snoop_ctrl`` passed every check of the report reader of the release. The detailed routing of ``bb_lsu`` and ``bb_mshr_file`` had not finished when these figures were written down. ``bb_arrays`` misses the SDC alone after global routing and was not routed
   * - ``make pnr`` of the whole block, 2600 × 2400 µm die, macros placed by the flow, density 0.60
     - commit 9f1cd98, the design before the snoop fix of this release, which changed the snoop controller only
     - worst setup slack −1.07 ns (total −50 ns) after detailed placement, before the timing repair. No setup or hold violation after the clock tree at either corner (worst setup slack +0.01 ns, shortest clock period 12.49 ns), but 57 max-slew violations (the write-mask pins ``A_BM`` of the data banks, 0.80 ns against 0.60 ns), 10 max-capacitance violations and 857 max-fanout violations (clock tree leaf buffers with up to 23 sinks against a limit of 8). Global routing was stopped unfinished after 110 minutes and 56 iterations to remove overflow. The design before the one-hot way prediction and the staged MSHR payload finished it, with a worst setup slack of −0.02 ns (one endpoint, slow corner) and no hold violation
   * - ``make pnr`` of the whole block, 3200 × 2600 µm die, macros placed by ``syn/macro_place.tcl``, density 0.35
     - commit ea8194e, whose RTL is that of commit 75b253d
     - global routing without overflow, worst setup slack −0.46 ns on 4 endpoints and worst hold slack +0.09 ns at its end, worst of both corners. Detailed routing was started and had not finished when these notes were written. A first floorplan missed setup by 1.04 ns after the clock tree
   * - ``make pnr SYN_TOP=bb_fabric_port`` with the settings of ``syn/config.mk``
     - commit ea8194e
     - passed every check of the current report reader: no router DRC violation or unrouted net, worst setup slack 3.403 / 4.354 ns and worst hold slack 0.316 / 0.203 ns (slow / fast corner), no max-slew, max-capacitance or max-fanout violation, 2,640 cells after timing repair

What was not run
----------------

* The whole block was not routed in detail for the release. Its synthesized logic is 74,617 cells without buffers. The release run on the 2600 × 2400 µm die stopped in global routing, so the block was laid out unit by unit, each unit with its floorplan of ``syn/config.mk`` and the same SDC, whose input and output delays then apply at the unit's own ports. The later run of the whole block on a new floorplan had not finished its detailed routing when these notes were written, so the paths that cross units are timed on global-routing estimates only.
* No KLayout DRC or LVS against the IHP rule decks was run. The router's own DRC count is the only design-rule check.
* No gate-level simulation with back-annotated delays was run. ``make gates`` simulates the synthesized netlist with zero delay.
* No power analysis was run, and the flow's IR-drop analysis is skipped because the flow configuration gives no supply voltages.
* ``make formal`` has no proofs of the access pipeline, the arrays, the snoop controller or the power controller. These are checked by the tests and the bound checkers only.
* The protocol model at three addresses (``make model-full``) was not rerun. The protocol model has not changed since its last run.
* Neither model has SRSP credits, so the snoop that waits for SRSP credits is checked by the release stress tests only.

Found for the release
---------------------

The stress tests written for the release found two faults, both fixed in it. Their tests are listed in the *Bushbaby-L1D design review* (Release stress tests).

* A snoop that had to wait for SRSP credits acted on the way it had looked up before the wait. When the core evicted the line and refilled the way meanwhile, the snoop answered with the data of the new line and invalidated or downgraded it, so a dirty line could be lost. The snoop controller now reads the duplicate tags again after the wait, and a victim entry is no longer locked during the wait.
* With ACK credits held by the home, an MSHR transaction ID was sent again while two grants on it still waited for their ACKs, one more than the interface specification allowed. The design was right, because the home matches an ACK by its line address, so the specification (Fabric port, ACK) now allows three open grants per ID, and the testbench's home checks that bound.

The register tests also found that the reset value of STATUS (ATTACHING and BUSY) disagreed with the text, which said the block was DETACHED after reset, and that the LOAD, STORE and MISS counters were not defined exactly. The documents now match the design.

Running the checks
------------------

A full ``.ci/run`` of release 1.0 in a fresh clone took 69 minutes of wall time and 138 CPU minutes on an 8-core machine that was also running four unit layouts and a soak with three simulations. With the home node added (378 tests and 5 gating comparisons, 60 mutants, 18 proofs), it took 41 minutes of wall time and 111 CPU minutes in a fresh clone with an empty ``HOME`` on an 8-core machine that was also running a whole-block layout, so about 60 to 80 minutes are expected on 2 cores. The testbenches are built side by side with two compile jobs each, the tests and proofs then run side by side, and the Verilator builds compile through ccache with the cache in ``build/ccache``. ``make test`` runs every test with assertions on and random initial values, then compares the port traffic of gated, override and pass-through clocks (``dv/gating/run.sh``). ``make soak`` runs the random, peers, lrsc, flush and power_down tests, with 20,000-access streams for random and peers, and takes about an hour with three simulations side by side.

``make gates`` takes the netlist of ``make synth`` from the build folder. To test the netlist of another run, name it with ``GATES_NETLIST=<path to 1_2_yosys.v>``. The SRAM macros are simulated with the models in ``dv/gates``, and the testbench is built without its bound checkers and array probes, because they name signals that the netlist does not keep. The Verilator build of the netlist takes 14 to 18 minutes with ``JOBS=2`` on a loaded machine.

Known issues
------------

The whole block is not yet shown at 80 MHz after routing. For the release its global routing ended without overflow, but with a worst setup slack of −0.46 ns on 4 endpoints, the worst from a tag's read data to the S2 register of the pipeline, and its detailed routing had not finished. A later run on the repaired design routed the whole block without a DRC violation and missed setup by 0.91 ns and hold by 0.47 ns on the extracted parasitics. The *Bushbaby layout* guide (Results) gives the figures of the design as it stands.

After global routing, 2 max-slew violations (``A_BM[48]`` of data bank 1 and ``A_MEN`` of duplicate tag 0, at most 0.01 ns over 0.60 ns) and 1 max-capacitance violation (``B_DOUT[12]`` of fill buffer half 0, 0.08 pF against 0.064 pF) are left. The electrical repair of that step left none, so they came from the timing repair and the incremental routing after it. ``make pnr`` fails when any max-slew or max-capacitance violation is left after routing. The release runs of ``bb_snoop_ctrl`` listed 2 max-slew violations (address pins of two duplicate tag macros, 0.61 ns against 0.60 ns) and 7 max-capacitance violations, which the reader now fails, and that unit was not laid out again.

The router's DRC count is not a sign-off check. The detailed router skips the LEF58 enclosure rules without a cut class on Cont, Via1 to Via4, TopVia1 and TopVia2 (warning DRT-0349), and ``make pnr`` runs no KLayout DRC against the IHP rule deck.

A drop of the home link without a reset of the block is not handled. ``make formal`` found three cases in the fabric port: a flit sent into the dropped link, a WriteBackDirty resumed without its header, and a second SNP credit. The interface specification requires a reset of the block whenever the home's link-up falls, and the proofs assume that.

``make formal`` proves the MSHR file properties to a depth of 24 cycles only, because PDR did not converge within five minutes. On a heavily loaded machine the victim buffer and MSHR file proofs can reach their 300 s limits, and a limit that is reached fails ``make formal``.

The pipeline model is small. ``make model`` runs it with two accesses per run and twice with three, where the third access is a load in one run and a store of a whole dword in the other, which has no peer store. The three-access runs, with their liveness property, reach both outcomes of the replay-queue follow rule and check that the queue keeps program order on each line. Both also reach a replay-queue op leaving S0 while the core has an access left to send. The load run checks that no load that hits is then held behind that op, and it fails without the core ready rule for that cycle. In the store run the access left is a store, which has no latency, so no check of that run depends on the rule. A partial store as the third access, a peer store in a run whose third access is a store, more than three accesses, more than one peer store and lines of more than one dword are not checked by ``make model``, as the *Access pipeline model* (Size, What the model leaves out) describes.

The protocol and pipeline models count no SRSP credits, so a snoop never waits for them in a model. The snoop that waits for SRSP credits, and the second duplicate tag read after the wait, are checked by the release stress tests alone (``release_starve_srsp``, ``release_snoop_held_srsp``, ``release_flush_starve``).

The latency check of the testbench cannot see every wait. The core model of the testbench holds every load that hits to 3 cycles, unless it was accepted in the cycle after a load or store to its line and ready was low in the cycle after it. Behind a load, that load must also have answered first and after more than 3 cycles. Behind a store, an older store to the same dword, or older stores to 8 other dwords, must have been accepted since the last FENCE, LR, SC or AMO answered, because only then can the store wait for the drain of its entry or for a free entry. Neither wait is seen at the ports, so a hit behind such a store stays exempt even when the store did not wait. In the same way, a load that missed without waiting cannot be told from a load that waited, because both answer late and first.

One mutant of the L1D is waived: m027 in ``dv/mutants/mutants.tsv``, with its reason.

Open store-drain slots are often lost. A store drain that bids for a slot left by the core is cancelled when the core sends a request in that slot after all, and the store buffer offers the entry again two cycles later. No target depends on it.

The clock-gate race is not reproduced. A difference in port traffic between gated and ungated clocks was once seen and could not be reproduced. ``make test`` now compares the cycle-stamped port traffic of a random mix, a flush, a power-down and wake and a reset in mid-traffic with the gates as designed, with the override set, and with a pass-through gate, and the three match.
