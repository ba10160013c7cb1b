# Gustavia-ROC

## Running the tests

Run every check that CI runs from the repository root:

```
make ci
```

This lints the RTL, runs every unit test in the simulator and in Verilator,
checks the design for latches, loops and undriven or multiply driven nets, and
runs the mutants of the units listed in `MUTANT_UNITS`. `make help` lists the
other targets, and `tools/README.rst` names the tool behind each step.

To run one unit, give its folder under `dv/units/`:

```
make test-unit UNIT=fcmd
make test-unit UNIT=fcmd RUNS=reset_random,backpressure
```

Each line of the unit's `tests.txt` is one run (`<run-name> <tb-top> <seed>
[+plusargs...]`), built from the unit's `files.f`. A run passes when the
simulator exits with 0 and its log holds a PASS line and no FAIL line. Logs are
written to `build/test/<unit>/<run-name>.log`. Give `BUILD=build/<name>` to
keep your outputs apart from other runs in the same tree. A unit folder may also hold an
executable `prepare`, which is run first with `build/test/<unit>` as its
argument, to generate files that the testbench includes.

A run listed in `dv/known_issues.txt` as `<unit>/<run-name>  <reason>` is
reported as KNOWN-FAIL and does not fail the target. Use `<unit>/verilator` for
a unit whose Verilator build or run is known to fail.
