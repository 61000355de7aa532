# Bushbaby

This repository holds two blocks of the memory system of a quad-core RV64 controller, each with its own top, file list, documents and tests: Bushbaby-L1D, the private L1 data cache of each core, and the Bushbaby home node, the directory home of four such caches. Both are written in SystemVerilog for IHP SG13G2 with SRAM macros and share one 80 MHz clock, the fabric package `rtl/bb_fabric_pkg.sv` and the build and test commands below.

## Bushbaby-L1D

Bushbaby-L1D is a private L1 data cache for an in-order RV64 core: 32 KiB, 4-way set-associative, 64-byte lines, write-back, kept coherent with MOESI over a credited five-channel fabric port. It is written in SystemVerilog for IHP SG13G2 with SRAM macros and one 80 MHz clock.

This is release 1.0 of the block, with later repairs of its power-down ready, of the matching of DAT flits to requests that have left, of Fills that fail on some of their flits, and of its control outputs at a reset asserted while the home runs, which now fall through gates straight from `rst_ni`. It has every feature listed below and no known data corruption or hang. What was run for the release, and what was not, is listed in `doc/release.rst`.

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
- Three-stage access pipeline with way prediction: a load that hits responds in 2 cycles with a correct prediction and in 3 on a mispredict.
- 8-entry coalescing store buffer with load forwarding, RVWMO ordering, FENCE.
- A-extension AMOs executed in the cache on lines in M or E, LR/SC with a reservation and a held fill acknowledgement for forward progress.
- 8 MSHRs with 4 merged secondary accesses each, hit-under-miss and miss-under-miss, in-order replay, Upgrade after a Shared fill with merged stores.
- 4-entry victim buffer, snoopable until the home acknowledges each eviction.
- Duplicate snoop tags answer missing snoops without touching the main arrays.
- Hardware flush of all 128 sets, power-down with a leave-coherence handshake and rejoin, APB registers, event counters, sticky errors with an interrupt.
- Build options `AMO_EN` (AMOs sent to the home when 0) and `SNOOP_FILTER_EN` (snoops look up the main tags when 0).

The ports, messages, registers and rules that you need to integrate or verify the block are in `doc/interface.rst`. The inside of the block is described in `doc/architecture.rst` and its layout in `doc/layout.rst`. The register header is `sw/bb_l1d_regs.h`.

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
- Back-invalidation of a snoop-filter way when a set is full, chosen by a victim pointer per set and carried out as an internal request in line order.
- Endpoint reset of any cache or of the I/O port in mid-traffic: snoops to the reset cache end as answered Invalid, lines it owned are handled as lost (other holders invalidated, LINE_LOST counted once), its own transactions end without answers, and its presence bits are scrubbed from all 512 sets before AttachAck.
- A four-cache system test with real Bushbaby-L1D blocks, the home, an AXI4 memory model and DMA traffic on the I/O port (`dv/system`).

The ports, messages, registers and outcomes are specified in `doc/home_interface.rst`, the inside of the block is described in `doc/home_architecture.rst`, and the register header is `sw/bb_home_regs.h`. The top is `bb_home` with the file list `rtl/bb_home.f`.

## Building and testing

| Command | What it does |
|---|---|
| `.ci/run` | the CI entry point: installs what is missing from Debian (make, g++, python3, ccache), checks the tools, then runs `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and `make mutants` |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the default, `AMO_EN=0` and `SNOOP_FILTER_EN=0` builds of the L1D and on `bb_home` |
| `make elab` | Yosys reads each build and rejects latches, combinational loops, undriven and multiply driven nets |
| `make test` | the unit tests, the L1D and home testbench tests and the four-cache system tests of `dv/tests/list`, each self-checking, on fixed seeds, with assertions on and random initial values, then the port-traffic comparison of gated, override and pass-through clocks (`dv/gating/run.sh`) |
| `make coverage` | line and branch coverage of `rtl/` over the test list without the system tests, with the exclusions of `dv/coverage/exclusions.txt` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make formal` | SymbiYosys proofs of the store buffer, credit counters, fabric port, replay queue, victim buffer and MSHR file of the L1D, and of the home's cache port, request table and memory port |
| `make model` | the Murphi protocol and pipeline models of the L1D and of the home node under rumur; `make model-full` runs the L1D protocol model at three addresses |
| `make soak` | the random, peers, lrsc, flush and power_down tests on all three builds over 50 further fixed seeds, with 20,000-access streams for random and peers (outside CI, about an hour with three simulations side by side) |
| `make synth` | synthesis of the L1D and of the home on IHP SG13G2, side by side, then the cell count and area of each (outside CI); `SYN_TOP=<design>` synthesizes one design |
| `make pnr` | the layout flow, to its final report on extracted parasitics, of the whole L1D with half of `JOBS` as threads, beside the eight units of the home, which is past 40,000 cells, with one thread each on the other half; then a check of each design's reports for router DRC violations, unrouted nets, slack at both corners, the slack of the L1D's reset paths to its outputs and max slew and capacitance, failing when any design fails (outside CI); `SYN_TOP=<design>` lays out one design, for example one unit of the L1D alone |
| `make gates` | the synthesized netlist through the smoke test in Verilator, and through a reset from X in Icarus Verilog that must leave every control output known (outside CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, rumur (Debian package), Icarus Verilog and the OpenROAD flow scripts with the IHP SG13G2 PDK in `$PDK_ROOT`.

Every target uses as many jobs as the machine has cores, or `JOBS` when you set it (for example `JOBS=2 make test`). The options of `make gates` and the run times of CI are given in `doc/release.rst`, and the layout flow, its floorplans, the checks of `make pnr` and its results in `doc/layout.rst`.

## Measured results

The figures below were measured on release 1.0. Those of `make test`, `make coverage`, `make formal` and `make mutants` come from `.ci/run` on the released design (commit 75b253d, which differs from the release in its documents only), and the others from the make target named in the row, run on the design of the release. Where a row was measured on an earlier design, the row says so. The `make test` figures of the first seven rows were measured again on the design as it stands on main, with the same results.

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
| cells and area after synthesis, macros included | reported | 165,417 cells, 3.68 mm² (90,800 of them are buffers, which global placement removes); 162,440 cells, 3.68 mm² on the design as it stands on main, in the synthesis step of `make pnr` | `make synth` |
| synthesized netlist: smoke test in Verilator, reset from X in Icarus Verilog | pass, every control output known | smoke 204 checks passed, reset check 44 passed and 0 failed, on release 1.0 and again on the netlist of the design as it stands on main | `make gates` |
| whole L1D at 80 MHz, setup and hold at both corners after routing, on extracted parasitics | no violation | not reached on the design as it stands: detailed routing did not finish (42,981 violations after its third pass); −0.230 ns setup on 35 endpoints and +0.281 ns hold at the end of global routing, worst of both corners; the last routed run (commit 0ea66b9, whose L1D RTL is that of the design as it stands, with a hold margin of 0.2 ns) missed by −0.912 / +4.584 ns setup and −0.470 / −0.198 ns hold (slow / fast corner) | `make pnr` |
| whole L1D, reset from `rst_ni` to the 12 control outputs, the interface specification's 8.75 ns after the edge | slack of at least 0 ns | +3.961 / +4.584 ns setup, +0.581 / +0.235 ns hold (slow / fast corner), on the extracted parasitics of the last routed run (commit 0ea66b9, whose L1D RTL is that of the design as it stands, with a hold margin of 0.2 ns) | `make pnr` |
| whole L1D, global routing overflow | none | none | `make pnr`, global routing step |
| whole L1D, router DRC violations, unrouted nets, max-slew and max-capacitance violations after routing | 0 each | not reached on the design as it stands; the last routed run (commit 0ea66b9, whose L1D RTL is that of the design as it stands, with a hold margin of 0.2 ns) had 0 router DRC violations and 0 unrouted nets, and 5 max-slew and 1 max-capacitance violations | `make pnr` |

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
| one L1D streaming 128 KiB against the home with a 34-cycle memory, fill-link utilization as the L1D's stream_bandwidth test measures it | at least 85% | 89.3% | `make test` (sys_stream) |
| home tests of `dv/tests/list` | all pass | 83 of 83 passed | `make test` |
| four-cache system tests of `dv/tests/list` (random traffic on the three L1D builds, flush and rejoin, L1D reset, 32 KiB stride, streaming, a late read error) | all pass | 9 of 9 passed, on the three L1D builds | `make test` |
| line and branch coverage of the home's RTL (`rtl/bb_home_*.sv`), within the coverage of all of `rtl/` | 90% each | 99.2% (1,130 of 1,139 lines), 98.1% (763 of 778 branches) | `make coverage` |
| directory pipeline model, two requests and one eviction | no error, every cover hit | no error, every cover hit, 53,416 states | `make model` |
| directory pipeline model, three requests and no eviction, filling the set | no error, every cover hit | no error, every cover hit, 198,116 states | `make model` |
| protocol model, two caches, two lines, one snoop-filter way | no error | no error, progress proved, 843,866 states | `make model` |
| protocol model with an endpoint reset, Detach and an I/O request, no evictions, with the check that a detached cache has no snoop to answer | no error | no error, progress proved, 841,298 states | `make model` |
| protocol model with two endpoint resets, no evictions; the same on one line with evictions; three caches with one reset | no error | no error, progress proved, 74,080, 95,977 and 304,732 states | `make model` |
| proofs of the cache port (credits, endpoint reset), memory port (read and write order, nothing lost) and request table (one admission per line, locks, order), with a cover run each | pass | all pass; the cache port unbounded (k-induction), the memory port bounded at 10 cycles, the request table at 7 | `make formal` |
| mutants of the home's units | every one killed, at most two waived in the whole table | 29 of 30 killed, m036 waived | `make mutants` |
| home units laid out alone, every check of `make pnr` | pass | on the design as it stands: `bb_home_evict`, `bb_home_regs`, `bb_home_cache_port` and `bb_home_io_port` pass; `bb_home_mem` (+0.30 ns after its clock tree) had not finished routing; `bb_home_table` misses by −1.48 ns during the timing repair after its clock tree and was not routed; `bb_home_engine` misses by −2.40 ns after placement and was not routed; the detailed routing of `bb_home_dir` did not finish (16,190 violations after its second pass, −0.097 ns setup at the end of global routing) | `make pnr` |

## Known issues

The issues of the L1D are explained in `doc/release.rst`.

| Issue | Reason |
|---|---|
| `make pnr` fails: the whole L1D is not shown at 80 MHz | on the design as it stands the detailed routing of the whole L1D did not finish in the run made for it (42,981 violations after its third pass, with 4 threads on a loaded machine), and global routing ended at −0.230 ns setup on 35 endpoints and +0.281 ns hold (`make pnr`); the last routed run, on commit 0ea66b9, missed by −0.912 ns setup and −0.470 / −0.198 ns hold (slow / fast corner) on the extracted wires, with 5 max-slew and 1 max-capacitance violations; the clock tree reaches the flops 2.1 to 5.5 ns after the edge and the clock gates at about 1.9 ns, so the gate enables lose about 3 ns and every input carries hold delay cells, and the estimated parasitics of the repair steps gave up about 0.85 ns of setup and 0.65 ns of hold to the extracted ones; `doc/layout.rst` gives the figures |
| the port budget leaves nothing between the blocks | each link's cycle is split between its two ends with nothing left over (8.75 ns for the L1D and 3.75 ns for the home on a link from the L1D, 3.75 ns and 8.75 ns on a link from the home), so the wires between the L1D and the home, clock skew between them and the output clamp of a powered-off L1D must be timed at the top level |
| the APB requester must be reset with the L1D | an access still open when `rst_ni` falls is never answered, as the interface specification (Reset) says; an integrator whose APB bridge also serves other cores cannot follow that rule |
| the home's link ports miss the current port budget at the top of the home | laid out whole to its clock tree on commit 0ea66b9, the worst cache-port or I/O-port input missed its 8.75 ns input delay by 2.56 ns, and 552 of its 729 output bits missed, every one a link output, by up to 1.82 ns against the 3.75 ns that the L1D allows (`make pnr SYN_TOP=bb_home` to the clock tree, then `openroad`); the budget counts from the edge at `clk_i`, and the 3.1 to 3.6 ns of the clock tree go against it on both sides; each port laid out alone meets it |
| `bb_mshr_file` laid out alone misses setup | −0.462 ns at the slow corner on commit 86c542c, from the DAT input to the data pins of the fill buffer, a path that the L1D has too (`make pnr SYN_TOP=bb_mshr_file`); plain `make pnr` lays out the whole L1D instead |
| small max-slew and max-capacitance violations are left after routing | 5 max-slew (up to 0.63 ns over) and 1 max-capacitance (0.01 pF over) on the last routed whole L1D (commit 0ea66b9), 2 max-slew and 1 max-capacitance at macro pins of `bb_snoop_ctrl` laid out alone (0.06 ns and 0.001 pF over), and 6 max-slew and 1 max-capacitance at the end of global routing of `bb_home_dir`; `make pnr` fails on any after routing |
| the router's DRC count is not a sign-off check | the router skips some LEF58 enclosure rules (DRT-0349), and no KLayout DRC or LVS is run |
| a home link drop without a reset of the L1D is not handled | the interface specification requires the reset, and the proofs assume it |
| the MSHR file proof is bounded | to 24 cycles, because PDR did not converge within five minutes |
| the pipeline model is small | at most three accesses, one-dword lines and one peer store |
| the formal proofs have wall-clock limits | on a heavily loaded machine the victim buffer and MSHR file proofs can reach their 300 s limits and fail |
| the latency check of the testbench cannot see every wait | some hits behind stores and some late loads stay exempt |
| the L1D models have no SRSP credits | the snoop that waits for them is checked by the release stress tests only |
| two mutants are waived | m027 of the L1D and m036 of the home in `dv/mutants/mutants.tsv`, each with its reason |
| open store-drain slots are often lost | a drain is cancelled when the core uses its slot after all and is offered again two cycles later; no target depends on it |
| the clock-gate race is not reproduced | a port-traffic difference between gated and ungated clocks was seen once; `make test` compares the three clock modes |
| the home's back-invalidation victim is chosen round robin | a per-set pointer steps past each victim, so the way taken is the least recently allocated only once a set has filled in pointer order; the plan asks for the least recently allocated way |
| a complete WriteBackDirty can be lost to an endpoint reset | one whose last flit has arrived but whose header has not yet entered the eviction queue is dropped with its data; its line then counts in LINE_LOST, as the specification (Endpoint reset) says, while the plan keeps it |
| a WriteUnique cut short is not detected | its staging buffer takes the I/O port's next data flits as the missing beats, as the home specification (Errors) says |
| `make pnr` fails: the home is not shown at 80 MHz | laid out alone, the request table misses setup by 1.48 ns during the timing repair after its clock tree (−3.48 ns after placement, down from −10.52 ns before its admission was restructured), from `admit` to the dependency rows and from a port reset through the ACK-wait allocation; the engine misses by 2.40 ns after placement (down from −4.63 ns), from the slot of an R beat to the DAT flit at the cache-port output; neither was routed; the detailed routing of the snoop filter did not finish (16,190 violations after its second pass, mostly Metal2 shorts and spacing at the macro pins) after global routing ended at −0.097 ns on 2 endpoints (`make pnr`); the global routing of the memory port had not finished either |
| the transaction slot is long | `rtl/bb_home_slot.sv` has about 1,000 lines, past the house limit for one module |
| the system test accepts older values after an L1D reset | every line that the reset core touched may read back an older value, not only the lines it owned; the exact set is checked by the home testbench |
| two home proofs are bounded | the memory port to 10 cycles and the request table to 7, because unbounded proofs did not converge in five minutes |
| the home's protocol model is small | one snoop-filter way and two lines; its reset, Detach and I/O configurations in `make model` run without evictions, and resets racing evictions on two lines were run by hand only; the victim pointer and the limit of four back-invalidations are not modelled |
| EvictAck can pass 24 cycles under a sustained full-rate flush | a unit harness saw 29 to 40 cycles with four caches flushing at full rate and busy deltas; `make test` measured 3; a later EvictAck is correct, only slower |
