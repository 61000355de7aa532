Bushbaby-L1D release 1.0
========================

Release 1.0 is the first release of Bushbaby-L1D. It has every feature listed in the README and no known data corruption or hang. This page says which checks were run for the release, on which design, and which were not run. The figures are in the README under *Measured results*, and the open points under *Known issues*.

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
     - ``bb_fabric_port``, ``bb_power_ctrl``, ``bb_victim_buffer`` and ``bb_snoop_ctrl`` pass every check. The detailed routing of ``bb_lsu`` and ``bb_mshr_file`` had not finished when these figures were written down. ``bb_arrays`` misses the SDC alone after global routing and was not routed
   * - ``make pnr`` of the whole block
     - commit 9f1cd98, the design before the snoop fix of this release, which changed the snoop controller only
     - no setup or hold violation after the clock tree at either corner (worst setup slack +0.01 ns). Global routing was stopped unfinished after 110 minutes

What was not run
----------------

* The whole block was not routed in detail. Its synthesized logic is about 75,000 cells without buffers, and the global routing of the whole block was stopped unfinished after 110 minutes and 56 iterations to remove overflow. The block was laid out unit by unit instead, each unit with the floorplan of ``syn/config.mk`` and the same SDC, whose input and output delays then apply at the unit's own ports. Paths that cross units are therefore timed only by the whole-block run, which ended after global routing.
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
