# Gustavia-ROC

Gustavia-ROC is the digital back end of a SiPM readout chip for a scintillator
calorimeter, written in SystemVerilog. It is built twice from one set of
units. The continuous build captures discriminator hits into an analog column
memory used as a latency buffer, matches accepts against the stored columns,
converts the matched columns with a Wilkinson ADC, subtracts pedestals and
suppresses empty channels, and sends framed events on a 32-bit uplink. The
train build keeps every column of a bunch train, converts them all after the
train and reads the map out over a daisy-chained single line.

Continuous build (`gr_cont_top`):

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

Train build (`gr_train_top`):

```
            bunch clock (5 MHz)                            core clock (384 MHz)
  i_start_acq, i_start_conv_n --> gr_fcmd (train phases, power pulsing)
                                    |  ^  conv_start, train number
  i_disc --> gr_trig --> gr_colmgr -+--+--> gr_l1m ---- stream FIFO --> gr_wilk --> gr_ped --> gr_evb
                            ^                                                                 |
                            +------------------------- return FIFO (columns, end of train) <--+
  I2C <--> gr_cfg ------------------------------------- mailbox ------------^          train map
  i_start_readout --> gr_dchain <-------------------- uplink FIFO <---------------- map reader
  o_dout, o_dout_oe, o_end_readout <--+                gr_xdom
```

## Features

- Continuous build `gr_cont_top`: 64 channels, 32 columns, 40 MHz bunch
  clock, 384 MHz core clock.
- Train build `gr_train_top`: 36 channels, 16 columns, 5 MHz bunch clock,
  384 MHz core clock, DAQ handshake of the SPIROC digital part.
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
  stuck flags, codes scaled to 12-bit weight, and a ramp range output that
  gives the ramp the resolution of each column.
- Pedestal subtraction and N-sigma suppression per channel and gain, with an
  on-chip statistics run (exact integer variance, integer square root).
- Framed uplink: two header words, column words, channel words, end-of-event
  word and zlib CRC-32; throttle, idle gap, busy at a high-water mark.
- Train sequencer with the phases IDLE, ACQUISITION, CONVERSION, CONVERTED,
  READOUT and DONE, wrong-phase edges ignored and counted, power pulsing of
  the front end, the ADC and the line driver with programmable settling.
- Train capture that keeps every column, saturation with blind and dropped
  hits counted, a BCID wrap count per column, and a column-major train map.
- Chain readout: the token is answered in every phase, one record per token,
  a programmable hold limit, and soft resets that close the record and pass
  the token before they act.
- I2C configuration with a triplicated, majority-voted register file,
  shadows loaded at phase boundaries, status counters and an indirect window
  to the core.
- A soft reset of either clock domain alone, through a handshake that clears
  both sides of every crossing together. Every asynchronous FIFO ends in a
  registered read side.

The interface is specified in `doc/interface.rst`, the architecture in
`doc/architecture.rst`, the crossings in `doc/crossings.rst`, the column
ownership protocol in `doc/column_protocol.rst`, the chain protocol in
`doc/chain_protocol.rst`, the verification in `doc/verification.rst` and
`doc/verification_train.rst`, and the design review in
`doc/design_review.rst`. The C register header is `sw/gr_regs.h`.

## Running the tests

Run every check that CI runs from the repository root:

```
make ci
```

This lints both tops, runs every unit test and both top-level testbenches in
the simulator and in Verilator, checks the design for latches, loops and
undriven or multiply driven nets, runs the formal proofs, measures line and
branch coverage, and runs the mutants of the units listed in `MUTANT_UNITS`.
It takes about half an hour on eight cores. `make help` lists the other
targets, and `tools/README.rst` names the tool behind each step. The Murphi
models need the Debian package `rumur` (`make model`, outside CI).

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
a unit whose Verilator build or run is known to fail. No run is listed there
at present.

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| Conversion time per column, R = 8 / 9 / 10 / 11 / 12 | 743 / 1,255 / 2,279 / 4,327 / 8,423 core cycles | --- | `make test-unit UNIT=wilk RUNS=measure_cont` |
| Ramp reset and settle per run | 82 cycles | at most 120 | `make test-unit UNIT=wilk RUNS=measure_cont` |
| Pedestal mean, 1,024 events, rms 0.5 to 20 LSB | worst 0.031 LSB from NumPy | 1/16 LSB | `make test-unit UNIT=ped RUNS=precision_cont` |
| Pedestal rms, same runs | worst 0.062 LSB from NumPy | 1/8 LSB | `make test-unit UNIT=ped RUNS=precision_cont` |
| Pedestal statistics over 1,024 events at the top, read back through I2C and the indirect window | every entry within the specification's bounds of NumPy | pass | `make stats-k10` (outside CI) |
| Accepts losing data: 10-bit conversion, latency 128, one bunch in ten with a hit, 100 kHz Poisson accepts, 2,062,677 bunches | 0 of 4,978 | below 0.1 % | `make loss` (about 3 minutes, outside CI) |
| Train conversion, full memory of 16 columns × 36 channels at 12 bits, every comparator near full scale, fall of `i_start_conv_n` to fall of `o_chip_sat` | 135,523 core cycles (worst of four chips) | at most 139,000 | `make train-full` (also `train_top/full` in CI) |
| Train readout of a full map, token to `o_end_readout` | 18,736-bit record, 18,738 bunch clocks (3.75 ms at 5 MHz) | within 4 ms (20,000 bunch clocks) | `make train-full`, `make test-unit UNIT=dchain RUNS=full_map` |
| Worst setup slack of `gr_cont_top`, core clock 384 MHz, ASAP7 slow corner with RAM macros | +472.0 ps | 0 or more | `make synth` (outside CI) |
| Worst setup slack of `gr_cont_top`, bunch clock 40 MHz, same run | +2,233.5 ps (crossing into the uplink FIFO's read register) | 0 or more | `make synth` |
| Cells of `gr_cont_top` after synthesis | 83,980 (20,250 registers, two fakeram7_256x34, two fakeram7_128x64) | --- | `make synth` |
| Worst setup slack of `gr_train_top`, core clock 384 MHz, same corner | +476.1 ps | 0 or more | `make synth SYNTH_TOP=gr_train_top` (outside CI) |
| Worst setup slack of `gr_train_top`, bunch clock 5 MHz, same run | +2,294.4 ps (crossing into the uplink FIFO's read register) | 0 or more | `make synth SYNTH_TOP=gr_train_top` |
| Cells of `gr_train_top` after synthesis | 52,677 (13,871 registers, three fakeram7_256x34, two fakeram7_128x64) | --- | `make synth SYNTH_TOP=gr_train_top` |
| Triplicated registers kept after synthesis, each top | 589 bits in three copies each | three copies | `make tmr-check` after `make synth` (add `SYNTH_TOP=gr_train_top` for the train top) |
| RTL line coverage over every unit run in Verilator | 98.8 % (2,530 of 2,560) | 90 % | `make coverage` (in CI) |
| RTL branch coverage, same runs | 97.0 % (930 of 959) | 90 % | `make coverage` |
| Testbench cover points | 57 of 57 reached | all | `make coverage` |
| Formal proofs: FIFO order and no loss, column states, soft-reset handshake within 12 bunch clocks | 4 of 4 proved unbounded | all proved | `make formal` (about one minute, in CI) |
| Murphi models: column ownership, crossing clear, token chain | 3 of 3 with no error found, about 2.5 minutes | no error within 5 minutes each | `make model` (outside CI) |

## Verification

- Unit testbenches for every unit and for the crossings and cells, each with
  its own model written from the specification (`dv/units/*`). The units with
  train logic test it in the train build.
- The continuous top-level testbench (`dv/tb`, `dv/units/cont_top`) replays
  stimulus files through bus-functional models of the discriminators, the
  analog memory, the comparators (driven by the ramp range output), the fast
  command source, the I2C master and the serializer receiver, and compares
  every frame word by word with the Python reference model (`dv/model`). Its
  29 runs include throttle, fast command errors, each soft reset alone in
  traffic, `i_rst_n` in traffic, a random start state, an accept, a hit and an
  I2C START in the first bunch after each reset, vetoes, BCID wraps and
  resyncs in the window, resolution changes in flight, comparator faults,
  window 3, truncation, suppression, and pedestal statistics runs read back
  through the indirect window, aborted and overlapped by table writes.
- The train top-level testbench (`dv/units/train_top`) puts four
  `gr_train_top` on one chain and one I2C bus with a DAQ model, checks that
  at most one chip drives the line in every bunch clock, and compares each
  chip's record bit by bit with the train model. Its 17 runs cover random
  trains, a full memory, saturation with a veto in the bunch of a new hit,
  comparator faults, resolution changes between trains, suppression, the hold
  limit, wrong-phase edges, chips without a map, each soft reset alone in
  every phase and while a chip holds the token, `i_rst_n` in a train, a random
  start state, first-bunch accesses, and a 5,000-bunch train across the BCID
  wrap.
- Three Murphi models: the column ownership protocol, the crossing clear and
  the token chain (`make model`).
- Formal proofs at small sizes (`dv/formal`, `make formal`) of the
  asynchronous FIFO (order, nothing lost or duplicated, pointers), the column
  manager (each column in one state, freed once, progress) and the soft-reset
  handshake (bounded completion, clear order). The same properties run in the
  simulator as concurrent assertions (`dv/units/formal_harness`).
- Mutants (`dv/mutants`): 38 rows across every unit; each is killed by its
  recorded test, proved equivalent (`make mutants-eqy`) or, for one row,
  waived with its reason. CI runs all of them.

## Known issues

- Place and route and the equivalence check of a routed netlist are not run
  yet (`make pnr` exits with an error). The gate-level run of the synthesized
  netlist has not been done.
- The minimum output delays in `syn/gr_cont_top.sdc` and
  `syn/gr_train_top.sdc` ask the bunch-domain outputs to hold 1 ns after the
  clock edge, which layout will have to meet with delay cells; hold is not
  checked by synthesis.
- In the train build the conversion flags and `ped_stale` have no field in
  the chain record; they are counted only in the core counters of the
  indirect window, and `CNT_CONV_TIMEOUT`, `CNT_CONV_STUCK` and
  `CNT_PED_STALE` stay at 0.
- The mutant M035d (reset value of `col_keep_r` in `gr_evb_writer`) is
  waived: it differs only in states that no legal stream reaches, which the
  equivalence proof cannot show.
- The uncovered lines and branches (about 1 % and 3 %) are mostly
  unreachable state-machine default arms and clamps above the legal range,
  not yet excluded.
