# Bushbaby

This repository holds two blocks of the memory system of a quad-core RV64 controller, each with its own top, file list, documents and tests: Bushbaby-L1D, the private L1 data cache of each core, and the Bushbaby home node, the directory home of four such caches. Both are written in SystemVerilog for IHP SG13G2 with SRAM macros and share one 80 MHz clock, the fabric package `rtl/bb_fabric_pkg.sv` and the build and test commands below.

## Bushbaby-L1D

Bushbaby-L1D is a private L1 data cache for an in-order RV64 core: 32 KiB, 4-way set-associative, 64-byte lines, write-back, kept coherent with MOESI over a credited five-channel fabric port. It is written in SystemVerilog for IHP SG13G2 with SRAM macros and one 80 MHz clock.

This is release 1.0 of the block. It has every feature listed below and no known data corruption or hang. What was run for the release, and what was not, is listed in `doc/release.rst`.

```
            core request/response                          APB
                     |                                       |
   +-----------------v-----------------+  close, flush  +----v-----------+
   | bb_lsu  S0 > S1 > S2              |<-------------->| bb_power_ctrl  |
   | replay queue, store buffer,       |  idle, done    | registers,     |
   | LR reservation, AMO ALU           |                | flush walk,    |
   +--+-----------+-----------+-----^--+                | attach/detach, |
      |           |           |     | snoop ops         | counters       |
 +----v-----+ +---v------+ +--v-----+---+ +----------+  +----+-----------+
 | bb_arrays| | bb_mshr_ | | bb_victim_ | | bb_snoop_|       |
 | banks,   | | file     | | buffer     | | ctrl     |       |
 | tags,    | | 8 MSHRs, | | 4 entries  | | dup tags |       |
 | state    | | fill buf | |            | |          |       |
 +----------+ +----+-----+ +-----+------+ +----+-----+       |
                   |             |             |             |
   +---------------v-------------v-------------v-------------v--------+
   |                        bb_fabric_port                             |
   +------+-------------+-------------+-------------+-------------+---+
         REQ           SNP           SRSP          DAT           ACK
```

### Features of the L1D

- 32 KiB, 4 ways, 128 sets, 64-byte lines; four 1024 x 64 data banks, four tag macros and four duplicate tag macros (IHP SRAM macros behind wrappers).
- Three-stage access pipeline with way prediction: a load that hits responds in 2 cycles with a correct prediction and in 3 with a phased read.
- 8-entry coalescing store buffer with load forwarding, RVWMO ordering, FENCE.
- A-extension AMOs executed in the cache on lines in M or E, LR/SC with a reservation and a held fill acknowledgement for forward progress.
- 8 MSHRs with 4 merged secondary accesses each, hit-under-miss and miss-under-miss, in-order replay, Upgrade after a Shared fill with merged stores.
- 4-entry victim buffer, snoopable until the home acknowledges each eviction.
- Duplicate snoop tags answer missing snoops without touching the main arrays.
- Hardware flush of all 128 sets, power-down with a leave-coherence handshake and rejoin, APB registers, event counters, sticky errors with an interrupt.
- Build options `AMO_EN` (AMOs sent to the home when 0) and `SNOOP_FILTER_EN` (snoops look up the main tags when 0).

The ports, messages, registers and rules that you need to integrate or verify the block are in `doc/interface.rst`. The inside of the block is described in `doc/architecture.rst`. The register header is `sw/bb_l1d_regs.h`.

## Bushbaby home node

`bb_home` is the directory home for four Bushbaby-L1D caches, with one I/O port for non-caching reads and writes, an AXI4 memory port and APB registers. It serializes requests per line, keeps a 4,096-entry snoop filter that records which caches hold each line, snoops only those caches, moves lines between caches and memory, and performs the atomics of caches built without `AMO_EN`. It runs on the L1D's clock and can be used alone: each cache port is the home end of the L1D's fabric link.

```
   cache ports 0..3                                   I/O port
         |                                               |
 +-------v------------+                         +--------v--------+
 | bb_home_cache_port | x4                      | bb_home_io_port |
 +--+------------+----+                         +--------+--------+
    | evictions  | requests, ACKs                        |
 +--v---------+ +v---------------------------------------v+   +--------------+
 | bb_home_   | | bb_home_table                            |   | bb_home_regs |
 | evict      | | per-line order, locks, ACK-wait table    |   | APB, errors, |
 |            | +-------------------+----------------------+   | counters     |
 |            |                     |                          +--------------+
 |            |   +-----------------v------+   +------------------------+
 |            |-->| bb_home_dir            |<->| bb_home_engine         |
 +-----+------+   | 512 x 8 snoop filter   |   | 8 slots, snoop         |
       |          +------------------------+   | sequencers, answers    |
       |                                       +-----------+------------+
       +---------------------------+-----------------------+
                                   |
                          +--------v---------+
                          | bb_home_mem      |  AXI4
                          +------------------+
```

### Features of the home node

- Four cache ports and one I/O port, each credited, with link-up handshakes.
- Snoop filter of 512 sets by 8 ways (eight two-port SRAM macros) with a read-modify-write pipeline that takes one lookup or delta per cycle and forwards its last two writes.
- ReadShared, ReadUnique, Upgrade, WriteBackDirty and EvictClean from four caches, with snoops only to recorded holders, one outstanding per cache, and cache-to-cache data through line buffers.
- AtomicUncached performed at the home, I/O ReadOnce and WriteUnique with byte strobes and same-line order.
- 8 transaction slots, a request table with one entry per (port, transaction ID) that never runs out, a 24-entry ACK-wait table.
- Eviction queues of 4 per cache, acknowledged at entry, a separate header path and a one-line writeback staging buffer per cache port.
- AXI4 reads and writes in decision order, with same-line hazards held back, and error responses reported as error answers and sticky errors.
- APB registers with sticky errors, an interrupt, port status and 15 event counters (`sw/bb_home_regs.h`).

Not yet built: back-invalidation of a snoop-filter way when a set is full (a request waits until a way frees), the handling of the lines and transactions of a cache whose link goes down (the lost-line checks, the scrub of its presence bits before AttachAck), and the four-cache system test with real L1Ds. The ports, messages, registers and outcomes are specified in `doc/home_interface.rst`, the inside of the block is described in `doc/home_architecture.rst`, and the register header is `sw/bb_home_regs.h`. The top is `bb_home` with the file list `rtl/bb_home.f`.

## Building and testing

| Command | What it does |
|---|---|
| `.ci/run` | the CI entry point: installs what is missing from Debian (make, g++, python3, ccache), checks the tools, then runs `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and `make mutants` |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the default, `AMO_EN=0` and `SNOOP_FILTER_EN=0` builds of the L1D and on `bb_home` |
| `make elab` | Yosys reads each build and rejects latches, combinational loops, undriven and multiply driven nets |
| `make test` | the unit and top-level tests of `dv/tests/list`, each self-checking, on fixed seeds, with assertions on and random initial values, then the port-traffic comparison of gated, override and pass-through clocks (`dv/gating/run.sh`) |
| `make coverage` | line and branch coverage of `rtl/` over the whole test list, with the exclusions of `dv/coverage/exclusions.txt` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make formal` | SymbiYosys proofs of the store buffer, credit counters, fabric port, replay queue, victim buffer and MSHR file of the L1D, and of the home's cache port, request table and memory port |
| `make model` | the Murphi protocol and pipeline models of the L1D and of the home node under rumur; `make model-full` runs the L1D protocol model at three addresses |
| `make soak` | the random, peers, lrsc, flush and power_down tests on all three builds over 50 further fixed seeds, with 20,000-access streams for random and peers (outside CI, about an hour with three simulations side by side) |
| `make synth` | synthesis on IHP SG13G2 and the flow's own post-synthesis timing, then the cell count, area and worst setup and hold slack read from the flow's reports (outside CI) |
| `make pnr` | the layout flow from floorplan to its final report, which extracts the routed wires, then a check of the flow's reports that fails on any router DRC violation, unrouted net or negative setup or hold slack at either corner (outside CI); `SYN_TOP=<unit>` lays out one unit alone |
| `make gates` | the synthesized netlist through the smoke test in Verilator, and through a reset from X in Icarus Verilog that must leave every control output known (outside CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, rumur (Debian package), Icarus Verilog and the OpenROAD flow scripts with the IHP SG13G2 PDK in `$PDK_ROOT`.

`make gates` takes the netlist of `make synth` from the build folder. To test the netlist of another run, name it with `GATES_NETLIST=<path to 1_2_yosys.v>`. The SRAM macros are simulated with the models in `dv/gates`, and the testbench is built without its bound checkers and array probes, because they name signals that the netlist does not keep. The Verilator build of the netlist takes 14 to 18 minutes with `JOBS=2` on a loaded machine. The flow's post-synthesis report gives the worst setup and hold path over both corners and names the corner it is at, so `make synth` prints one slack per check with its corner.

`make pnr` runs the flow to its final report, which extracts the parasitics of the routed wires with OpenRCX and times the design on them, and then checks the flow's own files with `syn/check_reports.tcl`. The check fails when a file, a section or a figure is missing or cannot be parsed, and when a figure is out of bounds:

| Figure | Read from | Bound |
|---|---|---|
| router DRC violations | the violation entries of `5_route_drc.rpt` and `detailedroute__route__drc_errors` in `5_2_route.json` | 0 in both |
| unrouted nets | the flow's routed check in `5_2_route.log`, which stops the flow with "Design has unrouted nets" and is otherwise followed by the design area line | 0 |
| extraction of the routed wires | the coupling capacitance step of OpenRCX in `6_report.log`, and no fallback to global-routing estimates | present |
| worst setup slack, slow and fast corner, on the extracted parasitics | `6_finish_corner_slack.rpt` | at least 0 ns |
| worst hold slack, slow and fast corner, on the extracted parasitics | as above | at least 0 ns |
| cells and area after the last timing repair | `globalroute__design__instance__count` and `globalroute__design__instance__area` in `5_1_grt.json` | reported |
| worst setup and hold slack after global routing, worst of both corners | `globalroute__timing__setup__ws` and `globalroute__timing__hold__ws` in `5_1_grt.json` | reported |
| antenna diodes added by the router's antenna repair | `detailedroute__antenna_diodes_count` in `5_2_route.json` | reported |
| cell area after routing | the design area line of `5_2_route.log` | reported |
| max-slew and max-capacitance violations of the routed design | `finish__timing__drv__max_slew` and `finish__timing__drv__max_cap` in `6_report.json` | reported |

A metric that the flow writes more than once is taken from its last entry, because the router runs again after each antenna repair. A metric must be a plain number, so `nan` or `inf` fails. The flow's metrics give the worst slack over all corners only, so `syn/corner_slack.tcl` is hooked into the final report (`POST_FINAL_REPORT_TCL`) and writes the worst setup and hold slack of each corner. The worse of the two corners must agree with the flow's own `finish__timing__setup__ws` and `finish__timing__hold__ws` to within 1 ps.

`syn/config.mk` holds a floorplan for the block and one for each unit, chosen by `SYN_TOP`, so that a unit is laid out alone with the same configuration and SDC, for example `make pnr SYN_TOP=bb_lsu`. A unit without macros needs no other change, because the macro placement and the SRAM power grid find no macros and do nothing. A unit's core is sized so that its synthesized cells fill about a third of it, well under the placement density of 0.60. When they do not, the placer raises the density on its own (warning GPL-0302 in `3_3_place_gp.log`) and the run no longer uses the density of the block. Each port of a unit gets the SDC's input and output delays, as a port of the block does.

A full `.ci/run` in a fresh clone took 69 minutes of wall time and 138 CPU minutes on an 8-core machine that was also running four unit layouts and a soak with three simulations, so 70 to 90 minutes are expected on 2 cores. Every target uses as many jobs as the machine has cores, or `JOBS` when you set it (for example `JOBS=2 make test`). The testbenches are built side by side with two compile jobs each, the tests and proofs then run side by side, and the Verilator builds compile through ccache with the cache in `build/ccache`.

## Measured results

The figures below were measured on release 1.0. Those of `make test`, `make coverage`, `make formal` and `make mutants` come from `.ci/run` on the released design (commit 75b253d, which differs from the release in its documents only), and the others from the make target named in the row, run on the design of the release. Where a row was measured on an earlier design, the row says so.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| data-bank read enables per load, average of the pointer-chase, stack-heavy and streaming programs | at most 1.15 | 0.48 | `make test` (bank_enables) |
| fill-link utilization, streaming 128 KiB, 40-cycle fills, 16-cycle eviction acks | at least 85% | 89.8% | `make test` (stream_bandwidth) |
| the same with 40-cycle eviction acks | reported | 59.5% (62.2% before the core port was closed in the cycle after each replay-queue op) | `make test` (stream_bandwidth) |
| missing snoops answered with no main tag access | at least 95% | 100% | `make test` (snoop_measure) |
| snoop latency on a miss, in the snoop measurement | 4 cycles | 2 (3 without the snoop filter) | `make test` (snoop_measure) |
| snoop latency with data, in the snoop measurement | 14 cycles | 12 (11 without the snoop filter) | `make test` (snoop_measure) |
| both snoop bounds on every snoop of every test | no violation | none, asserted in the pipeline checker | `make test` |
| line and branch coverage of `rtl/` | 90% each | 99.8%, 99.2% | `make coverage` |
| protocol model, two caches, one address | no error | no error, 1,275 states | `make model` |
| pipeline model, two accesses per run | no error | no error, 275,550 states | `make model` |
| pipeline model, three accesses per run, the third a load, with covers of both outcomes of the replay-queue follow rule and of a replay-queue op leaving S0 while the core has an access left | no error, every cover hit | no error, every cover hit, 2,503,418 states | `make model` |
| pipeline model, three accesses per run, the third a store of a whole dword, no peer store | no error, every cover hit | no error, every cover hit, 2,469,430 states | `make model` |
| protocol model, three addresses | no error | no error, 5,681,879 states (not rerun, the protocol model is unchanged since) | `make model-full` |
| seed soak: random, peers, lrsc, flush and power_down on the three builds, seeds 1001 to 1050, 20,000-access streams for random and peers | no failure | 750 passed, 0 failed (the three soaks before this release's snoop fix also gave 750 passed, 0 failed) | `make soak` |
| cells and area after synthesis, macros included | reported | 165,417 cells, 3.68 mm² (90,800 of them are buffers, which global placement removes) | `make synth` |
| synthesized netlist: smoke test in Verilator, reset from X in Icarus Verilog | pass, every control output known | smoke 204 checks passed, reset check 44 passed and 0 failed | `make gates` |
| whole block, worst setup slack at 80 MHz after detailed placement, before the flow's timing repair, worst of both corners, on the design before the snoop fix of this release | reported | −1.07 ns, total −50 ns | `make pnr`, report of the detailed placement step |
| whole block, setup and hold after the clock tree and the flow's timing repair, both corners, on the same design | no violation | 0 setup and 0 hold violations, worst setup slack +0.01 ns (slow corner), shortest clock period 12.49 ns | `make pnr`, report of the clock tree step |
| whole block, global routing of the same design | reported | stopped unfinished after 110 minutes and 56 iterations to remove overflow. The design before the one-hot way prediction and the staged MSHR payload finished it, with a worst setup slack of −0.02 ns (one endpoint, slow corner) and no hold violation | `make pnr`, global routing step |

### Home node

The figures below were measured on the home node as it stands on main. Those of `make test` come from the home tests of `dv/tests/list`, each measured as the *Bushbaby home node interface specification* (Performance) defines it, and the others from the make target in the row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| REQ flit at the input to AR valid, uncontended request to a line with no holder | at most 6 cycles | 6 | `make test` (latency_req_ar) |
| R beat at the input to its DAT flit at the output, Fill streamed from memory | at most 2 cycles | 2 | `make test` (latency_r_dat) |
| REQ needing snoops to the first SNP flit | at most 6 cycles | 6 | `make test` (latency_snoop) |
| last SRSP flit with data to the first DAT flit of the Fill | at most 3 cycles | 3 | `make test` (latency_srsp_dat) |
| EvictAck after the last flit, worst over four caches flushing at once | at most 24 cycles | 3 | `make test` (evict_ack_flush) |
| AXI R channel busy, four caches streaming reads of distinct lines, 40-cycle memory | at least 90% | 100% | `make test` (read_bandwidth) |
| requests to a line held by no other cache that send no snoop, four-cache random mix | at least 95% | 100% | `make test` (no_snoop) |
| one L1D streaming against the home with a 34-cycle memory | the L1D's 85% of the fill link | not measured, the system test with real L1Ds is not built | none |
| home tests | all pass | HOME_TESTS | `make test` |
| line and branch coverage of the home's RTL | 90% each | HOME_COVERAGE | `make coverage` |
| directory pipeline model, two requests and one eviction | no error, every cover hit | no error, every cover hit, 53,416 states | `make model` |
| directory pipeline model, three requests and no eviction, filling the set | no error, every cover hit | no error, every cover hit, 198,116 states | `make model` |
| protocol model, two caches, two lines, one snoop-filter way, without the I/O port, resets and Detach | no error | no error, progress proved, 748,490 states | `make model` |
| proofs of the cache port, memory port and request table | pass | HOME_FORMAL | `make formal` |
| mutants of the home's units | every one killed, at most two waived in the whole table | HOME_MUTANTS | `make mutants` |

### Layout, unit by unit

The block was laid out one unit at a time with `make pnr SYN_TOP=<unit>`, each unit with its floorplan of `syn/config.mk` and the SDC of the block, whose input and output delays then apply at the unit's own ports. The slacks are those of the final report, on the parasitics extracted from the routed wires. The runs shared a loaded 8-core machine with `SYN_CORES=2`, so the times are long.

| Unit | Die, µm | Cells after timing repair | Router DRC violations, unrouted nets | Worst setup slack, slow / fast corner, ns | Worst hold slack, slow / fast corner, ns | Time, min |
|---|---|---|---|---|---|---|
| target | | | 0, 0 | at least 0 | at least 0 | |
| `bb_fabric_port` | 340 × 340 | 2,575 | 0, 0 | 3.427 / 4.364 | 0.375 / 0.205 | 39 |
| `bb_power_ctrl` | 440 × 440 | 3,041 | 0, 0 | 5.539 / 7.502 | 0.201 / 0.197 | 62 |
| `bb_victim_buffer` | 860 × 860 | 11,558 | 0, 0 | 1.277 / 3.533 | 0.368 / 0.198 | 123 |
| `bb_snoop_ctrl` | 1000 × 500 | 1,901 | 0, 0 | 0.232 / 3.952 | 0.258 / 0.202 | 28 |
| `bb_lsu` | 900 × 900 | 18,724 | not finished: 14,264 violations after the second of up to 64 routing passes, when detailed routing had run for 2 hours 20 minutes | +0.024 after global routing, worst of both corners | 0.203 after global routing, worst of both corners | 48, then over 140 of detailed routing |
| `bb_mshr_file` | 1500 × 1500 | 39,285 | not finished: 46,575 violations after the first routing pass, when detailed routing had run for 1 hour 45 minutes | −0.070 after global routing, worst of both corners | 0.205 after global routing, worst of both corners | 77, then over 105 of detailed routing |
| `bb_arrays` | 1940 × 1440 | 27,402 | not routed, stopped in the first routing pass | −2.284 after global routing, worst of both corners | −0.062 after global routing, worst of both corners | stopped after 77 minutes of placement and global routing and 29 of detailed routing |

`bb_fabric_port`, `bb_power_ctrl`, `bb_victim_buffer` and `bb_snoop_ctrl` pass every check of `make pnr`. The detailed routing of `bb_lsu` and `bb_mshr_file` had not finished when these figures were written down, so their slacks are those of global routing. The worst path of `bb_mshr_file` after global routing is the combinational path from the DAT input to the load response, which the SDC gives 5 ns as a unit (3.75 ns at each port), although in the block it ends at the response register of the pipeline. `bb_arrays` cannot meet the SDC on its own, so its detailed routing was stopped to give the other units the machine. Its worst setup path runs from a data bank's read data to the snoop beat output. The macro's clock-to-output time is 7.4 ns at the slow corner, and the output delay of 3.75 ns leaves 8.75 ns for the whole path, but in the block this path ends at the fabric port's SRSP register in the same cycle, with no output delay to subtract. Its hold miss is at a bank's read enable, which the SDC's minimum input delay of 0.5 ns reaches sooner than a flop of the pipeline would.

## Known issues

| Issue | Reason |
|---|---|
| 80 MHz is shown on the routed units alone, and on the whole block up to the clock tree | the block was laid out unit by unit (see *Layout, unit by unit*), with the SDC's port delays at each unit's ports. The paths between units are timed only by the whole-block run, which left no setup or hold violation after the clock tree (worst setup slack +0.01 ns) on the design before the snoop fix of this release. Of the seven units, four pass every check of `make pnr`. The detailed routing of `bb_lsu` and `bb_mshr_file` had not finished when these figures were written down, and after global routing their worst setup slacks were +0.024 ns and −0.070 ns. `bb_arrays` cannot meet the SDC alone (−2.28 ns setup, −0.06 ns hold after global routing), for the reasons given under *Layout, unit by unit* |
| the block is laid out unit by unit, and `make pnr` of the whole block stops in global routing | the synthesized logic is 74,617 cells without buffers, well above 40,000. The global routing of the whole block was stopped unfinished after 110 minutes and 56 iterations to remove overflow, and the victim buffer alone (11,558 cells) took 86 minutes of detailed routing, so the whole block is not expected to route within a few hours on this machine. It was therefore laid out unit by unit, with the same configuration and SDC |
| the flow reports max-slew and max-capacitance violations on the macro units | after routing, the flow reports 2 max-slew violations on `bb_snoop_ctrl` (address pins of two duplicate tag macros, 0.61 ns against 0.60 ns) and 7 max-capacitance violations in its metrics, and none on `bb_fabric_port`, `bb_power_ctrl` and `bb_victim_buffer`. `make pnr` reports these counts without a bound. The whole-block run listed 57 max-slew violations after the clock tree (the write-mask pins `A_BM` of the data banks, 0.80 ns against the macro's 0.60 ns), 10 max-capacitance violations and 857 max-fanout violations (clock tree leaf buffers with up to 23 sinks against a limit of 8) |
| `make synth` reports one slack per check | the flow's post-synthesis report gives the worst setup and the worst hold path over both corners and names the corner, so `make synth` cannot print a separate slack for the other corner. `make pnr` prints both corners from its hook |
| the router's DRC count is not a sign-off check | the detailed router skips the LEF58 enclosure rules without a cut class on Cont, Via1 to Via4, TopVia1 and TopVia2 (warning DRT-0349), and `make pnr` runs no KLayout DRC against the IHP rule deck |
| a home link drop without a reset of the block is not handled | `make formal` found three cases in the fabric port (a flit sent into the dropped link, a WriteBackDirty resumed without its header, a second SNP credit); the interface specification requires a reset of the block whenever the home's link-up falls, and the proofs assume that |
| the MSHR file proof is bounded | `make formal` proves the MSHR file properties to a depth of 24 cycles only, because PDR did not converge within five minutes |
| the pipeline model is small | `make model` runs it with two accesses per run and twice with three, where the third access is a load in one run and a store of a whole dword in the other, which has no peer store. The three-access runs, with their liveness property, reach both outcomes of the replay-queue follow rule and check that the queue keeps program order on each line. Both also reach a replay-queue op leaving S0 while the core has an access left to send. The load run checks that no load that hits is then held behind that op, and it fails without the core ready rule for that cycle. In the store run the access left is a store, which has no latency, so no check of that run depends on the rule. A partial store as the third access, a peer store in a run whose third access is a store, more than three accesses, more than one peer store and lines of more than one dword are not checked by `make model`, as the *Access pipeline model* (Size, What the model leaves out) describes |
| the formal proofs have wall-clock limits | on a heavily loaded machine the victim buffer and MSHR file proofs can reach their 300 s limits, and a limit that is reached fails `make formal` |
| the latency check of the testbench cannot see every wait | the core model of the testbench holds every load that hits to 3 cycles, unless it was accepted in the cycle after a load or store to its line and ready was low in the cycle after it. Behind a load, that load must also have answered first and after more than 3 cycles. Behind a store, an older store to the same dword, or older stores to 8 other dwords, must have been accepted since the last FENCE, LR, SC or AMO answered, because only then can the store wait for the drain of its entry or for a free entry. Neither wait is seen at the ports, so a hit behind such a store stays exempt even when the store did not wait. In the same way, a load that missed without waiting cannot be told from a load that waited, because both answer late and first |
| the models have no SRSP credits | the protocol and pipeline models count no SRSP credits, so a snoop never waits for them in a model, and the snoop that waits for SRSP credits, and the second duplicate tag read after the wait, are checked by the release stress tests alone (`release_starve_srsp`, `release_snoop_held_srsp`, `release_flush_starve`) |
| two mutants are waived | m027 of the L1D and m036 of the home in `dv/mutants/mutants.tsv`, each with its reason |
| open store-drain slots are often lost | a store drain that bids for a slot left by the core is cancelled when the core sends a request in that slot after all, and the store buffer offers the entry again two cycles later. No target depends on it |
| the clock-gate race is not reproduced | a difference in port traffic between gated and ungated clocks was once seen and could not be reproduced. `make test` now compares the cycle-stamped port traffic of a random mix, a flush, a power-down and wake and a reset in mid-traffic with the gates as designed, with the override set, and with a pass-through gate, and the three match |
| the home's snoop filter has no back-invalidation | when all 8 ways of a set are taken by lines that no cache evicts, a request that needs an entry in that set waits without bound; it gives up its slot and retries, so requests to other lines go on (`random_set_conflict` keeps a set full for about half of each run without a hang, because its caches evict) |
| the home does not yet handle the lines of a cache whose link goes down | the port resets its own state and the queued snoops of that cache are answered Invalid, but a transaction that loses the owner's data, the lost-line count, the scrub of the cache's presence bits and the wait of AttachAck for that scrub are not built; a transaction ID that the cache reuses after its reset while an old request of that ID is still in a slot is dropped as a protocol error |
| a late read error of a streamed Fill is not reported to the cache | a Fill that streams from memory takes its error from the first R beat, so a memory that fails a burst only on a later beat gets a Fill without `err`; ERROR.MEM_READ is set (`read_error_beat`) |
| the home has not been synthesized or laid out | `make synth` and `make pnr` take the L1D only; the home's timing paths are budgeted in the *Bushbaby home node architecture* (Budgets) but not measured |
| the four-cache system test is not built | the home is tested with behavioural cache agents, not with four Bushbaby-L1D blocks, so the L1D's streaming target against the real home is not measured |
| two home proofs are bounded | `make formal` proves the memory port to a depth of 10 cycles and the request table to 7, because PDR and k-induction did not converge within five minutes |
| the home's protocol model runs without the I/O port, resets and Detach in `make model` | with the I/O port the model did not finish within ten minutes, and with an endpoint reset its progress check did not finish; the Detach run passes in 326 s and is kept out of `make model` for its length |
| EvictAck under a sustained full-rate flush | a unit harness of the eviction path that flushed four caches at the full rate while engine deltas took 10 to 25% of the directory's cycles saw EvictAcks of 29 to 40 cycles; the four-cache flush of `make test` measured 3. A later EvictAck is correct and only slows the L1D's streaming |
