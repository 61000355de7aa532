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

## Failures found

The first soak run gave 631 passed and 119 failed runs. Every failing run was added to `dv/tests/list`. The random and peers failures that need the long streams are listed as `random_long` and `peers_long`, which run the soak stream length, so `make test` repeats every one of them. You can also repeat a run by hand with its build, test and seed, for example:

```
build/soak/top_noamo/sim +test=random +seed=1004 +verilator+seed+1004 +verilator+rand+reset+2 +stream_length=20000
```

Add `+trace +trace_from=N +trace_to=M` to print the port traffic around a failing cycle. The failures fell into the groups below, and each is now resolved. Every listed entry passes in `make test`, so none is flagged `known` any more.

| Failure | Seeds | Resolution |
|---|---|---|
| `a_no_rsp_in_reset` or `a_no_ready_in_reset` fired at the first clock edge | 1008, 1010, 1012, 1017, 1023, 1028, 1050, all tests and builds | a simulation artifact: when the synchronized reset starts low under random initial values it never falls, so flops with an asynchronous reset keep their random values until the first clock edge, where they are reset. The two checks now start after the first clock edge |
| a data snoop answered after 15 cycles, above the 14-cycle bound | random 1004 (`AMO_EN=0`), random 1046 (default), peers 1025 and 1038 (`SNOOP_FILTER_EN=0`), peers 1046 (default) | the snoop op is now announced in the arrival cycle, lower sources are kept out of S0 for a cycle after the announce, and an AMO in the AMO stage to the snooped line is cancelled instead of being waited for. The pipeline checker asserts both snoop bounds |
| a missing snoop answered after 5 cycles, above the 4-cycle bound | random 1015, 1032, 1043, 1046 (`SNOOP_FILTER_EN=0`) | without the duplicate tags a snoop now waits only for a pending write to its own line, not to its set |
| the home model reported data from a line that it does not record for the cache | random 1014, 1022, 1041, 1043 | testbench. The home model now keeps a record of a dirty victim entry that answered a snoop, and accepts the same data again until the writeback arrives |
| the home model sent an EvictAck later than 24 cycles | random 1011 | testbench. The home model no longer lets its random DAT idle push an EvictAck past its own deadline |

A second soak on the design with these fixes, with the same seeds, gave 750 passed and 0 failed. A third soak, with the same seeds, on the design with the one-hot way prediction, the staged MSHR payload and the closed core port after a replay-queue op, also gave 750 passed and 0 failed. A fourth soak, with the same seeds, on the design of release 1.0 (with the second duplicate tag read after a snoop's wait for SRSP credits) gave 750 passed and 0 failed in 67 minutes with `SOAK_JOBS=3` on a loaded machine.
