# Mutants

Every row of `mutants.tsv` is a deliberate test bug. It is a one-line fault in the RTL of a unit, and it is applied only to a copy of the repository under `build/mutants/`, never to `rtl/`. A mutant is killed when the test named in its row fails, by a check, an assertion or the testbench's cycle watchdog. A build error or a wall-clock time-out is no kill.

## Drawing lines

`draw.sh` lists the lines of the unit RTL that hold a statement (an assignment, a condition or a case item) and sorts each into control or data. It draws 15 control and 15 data lines with `shuf` from a fixed byte stream, so a draw can be repeated exactly, and picks one fault for each line. The table is written once. To add rows later, run:

```
dv/mutants/draw.sh --add 2 1
```

This appends two control and one data line that are not in the table yet. Existing rows are never rewritten.

The L1D and the home node draw their lines separately, each from its own units and with its own byte stream, into the same table. Name the block with `--block home` (the L1D is the default):

```
dv/mutants/draw.sh --block home            # the home's first draw of 30 lines
dv/mutants/draw.sh --block home --add 0 3  # three more data lines of the home
```

| Fault | Change |
|---|---|
| negate | A condition or boolean assignment is inverted |
| and-or, or-and | The first `&&` becomes `\|\|`, or the reverse |
| eq-ne, ne-eq | The first `==` becomes `!=`, or the reverse |
| lt-le | The first `<` becomes `<=` (likewise `>` and `>=`), or the reverse |
| off-by-one | The first constant outside a bit select is raised by one |
| invert-bit | A constant bit is inverted, or bit 0 of a data value is inverted |
| drop-term | The last term of an OR or a sum is removed |
| swap-mux | The two arms of a `?:` are exchanged |
| case-outcome | A case item takes the outcome of the item next to it |
| stuck-0, stuck-1 | The line drives all zeros or all ones |

A line is stuck at 0 or 1 only when no other fault applies to it. Among the others, the fault is chosen by a CRC of the file name and line number.

## Table columns

| Column | Contents |
|---|---|
| id | Mutant name, `m001` onwards |
| unit, file, line | Where the fault is placed |
| class | `control` or `data` |
| fault | Fault from the table above |
| old, new | The whole line before and after, without indentation |
| kind, test, build, seed | The test that must kill the mutant, as in `dv/tests/list` |
| status | `open`, `equivalent` with the eqy or mcy run that proves it, or `waived:` with a reason |

A row is removed only when its mutant does not build or its line is gone. When edits above a line have moved it, `run.sh` applies the row to the nearest line with the same text. When a module is split and the line moves unchanged into a new file, the row's file and line columns are updated to follow it. When the test that the draw picked for a row cannot reach its line (an I/O line given a test without I/O traffic, for example), the row names the test that reaches it instead. At most two rows can be waived.

## Running mutants

```
dv/mutants/run.sh                  # units listed in dv/mutants/ci_units
dv/mutants/run.sh bb_fabric_port   # the rows of one or more units
dv/mutants/run.sh --all            # every row
```

The tests are first run once without a mutant, all together in one copy under `build/mutants/base`. Then each mutant is applied to its own copy, its test is written as a one-line `dv/tests/list`, and `dv/run_tests.sh` builds and runs it. A row whose test is not in `dv/tests/list` is not run. Each copy builds with `-j 2`, and the script runs as many copies side by side as fit in `JOBS`, which defaults to the number of cores (four on 8 cores, one on 2 cores). A copy is stopped after 1200 s. You can change these with `MUTANT_JOBS`, `MUTANT_PARALLEL` and `MUTANT_TIMEOUT`.

When you run the mutants through `make mutants`, the copies compile through ccache with the cache in `build/ccache`. The copy without a mutant then reuses the objects of `make test`. A mutant still recompiles its whole testbench, because Verilator flattens the design into one class whose member layout changes with any edit, so only the Verilator runtime library is found in the cache.

| Result | Meaning |
|---|---|
| killed | The test failed |
| survived | The test passed |
| no kill | The mutant did not build, timed out or left the line unchanged, or the test fails without it |
| line gone | The old text is no longer at that line |
| not run | The test is not in `dv/tests/list` yet |

The closing line reads `N passed, N failed`, where passed counts killed mutants and failed counts survivors that are not marked equivalent or waived. The script exits non-zero when a mutant of a unit in `ci_units` is not killed and is not marked equivalent or waived. This includes a mutant that could not run. A unit is added to `ci_units` when its own tests first pass.
