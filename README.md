# Gustavia-ROC

Gustavia-ROC is the digital back end of a SiPM readout chip for a scintillator
calorimeter, written in SystemVerilog. It captures discriminator hits into an
analog column memory used as a latency buffer, matches accepts against the
stored columns, converts the matched columns with a Wilkinson ADC, subtracts
pedestals and suppresses empty channels, and sends framed events on a 32-bit
uplink. A second build with 36 channels and 16 columns keeps a whole bunch
train and reads it out over a daisy-chained single line.

```
            bunch clock (40 MHz)                           core clock (384 MHz)
  i_fcmd --> gr_fcmd --+                          |
  i_disc --> gr_trig --+--> gr_colmgr <-----------+---- return FIFO <-------------+
                              |  ^                |                               |
          o_col_sel/erase <---+  |                |                               |
                              v  |                |                               |
                            gr_l1m --------- stream FIFO --> gr_wilk --> gr_ped --> gr_evb
  I2C <--> gr_cfg ------------------------- mailbox -------------------^            |
  o_up_data <-- gr_uplink <--------------- uplink FIFO <------------------------------+
                                          gr_xdom
```

## Features

- Continuous build `gr_cont_top`: 64 channels, 32 columns, 40 MHz bunch
  clock, 384 MHz core clock.
- 8-bit extended Hamming fast commands with single-error correction and
  double-error detection: BC0, accept, calibration pulse, resync, event-counter
  reset.
- Every discriminator pulse of 1 ns or more is caught; two speculative columns,
  a noise veto that erases exactly its bunch's column.
- Latency 1 to 255 bunches and window 0 to 3 bunches, matched on a 9-bit
  timestamp, so BCID wraps and BC0 jumps do not affect matching.
- 16-entry accept queue with empty records, overflow records kept in order, and
  settings carried with the events through CONFIG entries.
- 8 to 12-bit Gray-counter Wilkinson conversion, comparator timeout and
  stuck flags, codes scaled to 12-bit weight.
- Pedestal subtraction and N-sigma suppression per channel and gain, with an
  on-chip statistics run (exact integer variance, integer square root).
- Framed uplink: two header words, column words, channel words, end-of-event
  word and zlib CRC-32; throttle, idle gap, busy at a high-water mark.
- I2C configuration with a triplicated, majority-voted register file,
  shadows loaded at phase boundaries, status counters and an indirect window
  to the core.
- A soft reset of either clock domain alone, through a handshake that clears
  both sides of every crossing together.

The interface is specified in `doc/interface.rst`, the architecture in
`doc/architecture.rst`, the crossings in `doc/crossings.rst`, the
verification plan in `doc/verification.rst` and the design review in
`doc/design_review.rst`. The C register header is `sw/gr_regs.h`.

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
make test-unit UNIT=fcmd RUNS=all,random_2
```

Each line of the unit's `tests.txt` is one run (`<run-name> <tb-top> <seed>
[+plusargs...]`), built from the unit's `files.f`. A run passes when the
simulator exits with 0 and its log holds a PASS line and no FAIL line. Logs are
written to `build/test/<unit>/<run-name>.log`. Give `BUILD=build/<name>` to
keep your outputs apart from other runs in the same tree. A unit folder may
also hold an executable `prepare`, which is run first with `build/test/<unit>`
as its argument, to generate files that the testbench includes.

A run listed in `dv/known_issues.txt` as `<unit>/<run-name>  <reason>` is
reported as KNOWN-FAIL and does not fail the target. Use `<unit>/verilator` for
a unit whose Verilator build or run is known to fail.

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| Conversion time per column, R = 8 / 9 / 10 / 11 / 12 | 743 / 1,255 / 2,279 / 4,327 / 8,423 core cycles | --- | `make test-unit UNIT=wilk RUNS=measure_cont` |
| Ramp reset and settle per run | 82 cycles | at most 120 | `make test-unit UNIT=wilk RUNS=measure_cont` |
| Pedestal mean, 1,024 events, rms 0.5 to 20 LSB | worst 0.031 LSB from NumPy | 1/16 LSB | `make test-unit UNIT=ped RUNS=precision_cont` |
| Pedestal rms, same runs | worst 0.062 LSB from NumPy | 1/8 LSB | `make test-unit UNIT=ped RUNS=precision_cont` |
| Accepts losing data: 10-bit conversion, latency 128, one bunch in ten with a hit, 100 kHz Poisson accepts, 2,062,677 bunches | 0 of 4,978 | below 0.1 % | `make loss` (about 3 minutes, outside CI) |
| Worst setup slack, core clock 384 MHz, ASAP7 slow corner with RAM macros | +445.6 ps | 0 or more | `make synth` (outside CI) |
| Worst setup slack, bunch clock 40 MHz, same run | +219.3 ps | 0 or more | `make synth` |
| Cells of `gr_cont_top` after synthesis | 80,084 (19,902 registers, two fakeram7_256x34, two fakeram7_128x64) | --- | `make synth` |
| Triplicated registers kept after synthesis | 541 bits in three copies each | three copies | `make tmr-check` after `make synth` |
| RTL line coverage over every unit run in Verilator | 99.0 % (2,037 of 2,057) | 90 % | `make coverage` (about 10 minutes, outside CI) |
| RTL branch coverage, same runs | 97.3 % (758 of 779) | 90 % | `make coverage` |
| Formal proofs: FIFO order and no loss, column states, soft-reset handshake within 12 bunch clocks | 4 of 4 proved unbounded | all proved | `make formal` (about one minute, in CI) |

## Verification

- Unit testbenches for every unit and for the crossings and cells, each with
  its own model written from the specification (`dv/units/*`).
- The continuous top-level testbench (`dv/tb`, `dv/units/cont_top`) replays
  stimulus files through bus-functional models of the discriminators, the
  analog memory, the comparators, the fast command source, the I2C master and
  the serializer receiver, and compares every frame word by word with the
  Python reference model (`dv/model`). Its 23 runs include throttle, fast
  command errors, each soft reset alone in traffic, `i_rst_n` in traffic, a
  random start state, vetoes, BCID wraps and resyncs in the window,
  resolution changes in flight, comparator faults, window 3, truncation and
  suppression.
- Two Murphi models of the column ownership protocol and of the crossing
  clear (`make model`, outside CI, about two minutes).
- Formal proofs at small sizes (`dv/formal`, `make formal`) of the
  asynchronous FIFO (order, nothing lost or duplicated, pointers), the column
  manager (each column in one state, freed once, progress) and the soft-reset
  handshake (bounded completion, clear order). The same properties run in the
  simulator as concurrent assertions (`dv/units/formal_harness`).
- Mutants (`dv/mutants`): 29 rows drawn so far for every unit except the
  train readout; each is killed by its recorded test or proved equivalent
  (`make mutants-eqy`). CI runs all of them.

## Known issues

- The train build (`gr_train_top`, `gr_dchain`, the train sequencer in
  `gr_fcmd` and the train map in `gr_evb`) is not built yet. Its interface is
  specified in `doc/interface.rst`.
- Place and route and the equivalence check of a routed netlist are not run
  yet (`make pnr` exits with an error). The gate-level run of the synthesized
  netlist has not been done.
- Coverage is measured by `make coverage` but is not part of CI yet. The
  uncovered branches are mostly unreachable state-machine default arms and
  resolution clamps above the legal range, not yet excluded.
- Only the first run of each unit is run in Verilator in CI; `make coverage`
  runs all of them in Verilator.
- The worst bunch-clock path after synthesis (+219 ps) runs from the uplink
  FIFO storage through the CRC network of `gr_uplink`; it may need a register
  stage after layout.
- The minimum output delays in `syn/gr_cont_top.sdc` ask the bunch-domain
  outputs to hold 1 ns after the clock edge, which layout will have to meet
  with delay cells; hold is not checked by synthesis.
