# Agusan-D2D

Agusan-D2D is a die-to-die adapter written in SystemVerilog, with testbenches in C++ and
SystemVerilog under Verilator.

## Running the checks

```
make lint elab test
```

`make lint` runs Verilator (`-Wall`) and slang over `rtl/agd.f`, `make elab` elaborates the
design in Yosys and rejects latches, combinational loops and conflicting or missing drivers,
and `make test` builds every testbench and runs every test. `make test ONLY=prim` runs one
bench. Build products go to `build/`, and the result of each test is written to
`build/test_results.txt`. CI runs `bash .ci/run`, which installs the packages and then runs
the same command.

## Layout

| path | contents |
| --- | --- |
| `rtl/` | design sources, `agd.f` file list in compile order, `lint_waivers.vlt` |
| `syn/` | elaboration script, macro stubs and RAM shape check for synthesis |
| `dv/<bench>/` | one testbench per folder with its `bench.mk` |
| `dv/tests/cases/` | test data shared by benches |
| `dv/run_tests.sh` | test runner used by `make test` |
| `dv/known_issues.txt` | tests that are known to fail, with the reason |
| `doc/` | design notes |

## Adding a testbench

A bench lives in `dv/<bench>/` and has a `bench.mk` that the Makefile includes. It must:

- add its name to `BENCHES` and set `BIN_<bench>` to `build/<bench>/V<top>`,
- give the rule that builds that binary with `$(VERILATOR) $(VERILATOR_FLAGS)` and
  `-Mdir build/<bench>`,
- add its tests to `TESTS` as `<bench>:<test>:<seed>`.

Each test is run as `V<top> +test=<test> +seed=<seed>` with random initial state, and passes
when the binary exits with status 0 and prints a line starting with `TEST PASSED`. A failing
test listed in `dv/known_issues.txt` is reported as known and does not fail the run, but it
is still counted as failed.

## Results

| check | result |
| --- | --- |
| lint | |
| elab | |
| test | |
