# Soak runs

`make soak` runs the random, peers, lrsc, flush and power_down top-level tests on the default, `AMO_EN=0` and `SNOOP_FILTER_EN=0` builds, over the 50 fixed seeds 1001 to 1050. The random and peers streams are 20,000 accesses long instead of the CI lengths. It is not part of CI. Each build is made once in `build/soak` and reused while no file under `rtl/` or `dv/tb/` is newer than it.

Every run is self-checking in the same way as `make test`. The script prints a line per run, the time per test and build, the failing runs, and last `N passed, N failed`. It exits non-zero when a run fails, times out or cannot be built. The logs are kept in `build/soak/logs`, one per test, build and seed.

| Variable | Default | Meaning |
|---|---|---|
| `SOAK_JOBS` | `nproc` | simulations run side by side |
| `JOBS` | 2 | Verilator build threads |
| `SOAK_STREAM_LENGTH` | 20000 | accesses per random and peers stream (`+stream_length`) |
| `SOAK_RUN_LIMIT` | 7200 | wall-clock limit of one run in seconds |

On a shared machine you should limit the simulations, for example `SOAK_JOBS=3 make soak`.

## Run time

The times below are for one seed, measured with three simulations side by side on a loaded 8-core machine. They are nearly the same on all three builds. The whole soak (750 runs) took 59 minutes with `SOAK_JOBS=3`.

| Test | Simulated cycles | Wall time |
|---|---|---|
| random | about 460,000 | 35 to 37 s, at most 58 s |
| peers | about 460,000 | 41 to 43 s, at most 65 s |
| flush | about 6,000 | 0.5 s |
| power_down | about 5,000 | 0.5 s |
| lrsc | about 1,000 | 0.1 s |

The lrsc, flush and power_down tests do not take the stream length, so their soak runs only vary the seed.

## Known failures

The first soak run gave 631 passed and 119 failed runs. Each failing run is listed in `dv/tests/list` with the flag `known`. Note that `make test` runs those entries at the CI stream lengths, where only the reset failures come back. You can repeat any other one with its build, test and seed, for example:

```
build/soak/top_noamo/sim +test=random +seed=1004 +verilator+seed+1004 +verilator+rand+reset+2 +stream_length=20000
```

Add `+trace +trace_from=N +trace_to=M` to print the port traffic around a failing cycle. The failures fall into the groups below.

| Failure | Builds | Seeds | Reading |
|---|---|---|---|
| `a_no_rsp_in_reset` or `a_no_ready_in_reset` fires at the first clock edge (reported at 6 ns), in every test | all | 1008, 1010, 1012, 1017, 1023, 1028, 1050 | depends only on `+verilator+seed`, which sets the random initial values. Core response valid or ready is high while `rst_ni` has been low since 1 ns, which the interface specification forbids in reset. A likely cause is that the synchronized reset starts low under random initial values and so never falls, and flops with an asynchronous reset then keep their random values until the first clock edge. Silicon resets on the level, so this may be a simulation artifact, which still has to be confirmed in the design |
| a data snoop is answered after 15 cycles, above the 14-cycle bound | all | random 1004 (`AMO_EN=0`), random 1046 (default), peers 1025 and 1038 (`SNOOP_FILTER_EN=0`), peers 1046 (default) | the data starts 8 cycles after the SNP flit, one more than the bound leaves. In every traced case the snoop arrived while the cache was busy with the snooped line or with installs: an AMO or load to the line accepted in the SNP cycle right after a successful SC (peers), or fills being installed (random). The interface specification lets a snoop wait only for one bank write already under way. The directed test `review_partial_overlap_snoop` shows the same on the default and `AMO_EN=0` builds, where the SNP flit arrives with the second of two partial-overlap loads |
| a missing snoop is answered Invalid after 5 cycles, above the 4-cycle bound | `SNOOP_FILTER_EN=0` | random 1015, 1032, 1043, 1046 | without the duplicate tags the snoop goes through the pipeline. In the traced cases (1015, 1046) the core port accepted an access (an SC, a load) in the cycle of the SNP flit or the next one, and the answer came one cycle late |
| the home model reports that a line it does not record for the cache was answered with data | all | random 1014, 1022, 1041, 1043 | testbench. The line sits in a dirty victim entry whose WriteBackDirty waits for REQ credits. A first snoop removes the cache from the directory, and a later stray snoop is answered InvalidData from the entry, as the snoop table requires. The home model expects no data because it has not yet received the writeback |
| the home model sends an EvictAck later than 24 cycles | default | random 1011 | testbench. The home held all 4 DAT credits with the EvictAck ready from cycle 190,052, and its 20% random DAT idle kept it from sending until cycle 190,061 |
