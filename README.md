# Gustavia-ROC

Gustavia-ROC is the digital back end of a SiPM readout chip for a scintillator
calorimeter, written in SystemVerilog. It is built twice from one set of
units. The continuous build captures discriminator hits into an analog column
memory used as a latency buffer, matches accepts against the stored columns,
converts the matched columns with a Wilkinson ADC, subtracts pedestals and
suppresses empty channels, and sends framed events on a 32-bit uplink. It
also measures each discriminator pulse's time over threshold, adds the
energies into four trigger cells and sends their sums for every bunch, at a
fixed latency, on a second 32-bit link. It can stamp each hit with the time
of its leading edge against its bunch, read from an interpolator in the
analog half in units of 81.4 ps, in place of the Wilkinson time. Both builds
can convert the high-gain and low-gain samples of every cell together and
pick the gain of each channel, and both count the upsets that the
triplicated configuration repairs, check the shadows against the register
file, and compute CRC-32 signatures of the register file and of the
per-channel tables, which the chip compares with references that you
write. The train build keeps every column of a bunch train, converts them
all after the train and reads the map out over a daisy-chained single line.

This is release 1.0 with the trigger-primitive link, the fine time stamps,
automatic gain selection and the readback signatures added. Both tops were
laid out at full size on ASAP7 from the present RTL, with every net routed, no router DRC violation and no negative setup or hold slack at the
slow and fast corners, and each routed netlist proved equal to its RTL.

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
             ^---------------------------- table messages <-- gr_tabcrc <-- scan of gr_ped and gr_tp
  o_up_data <-- gr_uplink <--------------- uplink FIFO <------------------------------+
                                          |
  i_disc ----------------------------------------------------------> gr_tp (TOT, cell sums)
                                                                       | ^
  o_tp_data <-- gr_tplink <-------------- result array <---------------+ |
                    +--------------- bunch count (Gray) -----------------+
  gr_colmgr ------------------------- column messages --> gr_fine (hit times, stamp store) --> gr_wilk
                                                            ^
  i_fine_ready, i_fine_taps, i_fine_coarse_* ---------------+--> o_fine_sel, o_fine_clear, o_fine_count_*
  i_cmp (high gain), i_cmp_low (low gain) --> gr_wilk (dual charge run, gain pick) --> o_rd_dual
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
             ^------------------------------------ table messages <-- gr_tabcrc <-- scan of gr_ped
  i_start_readout --> gr_dchain <-------------------- uplink FIFO <---------------- map reader
  o_dout, o_dout_oe, o_end_readout <--+                gr_xdom
  i_cmp (high gain), i_cmp_low (low gain) --> gr_wilk (dual charge run, gain pick) --> o_rd_dual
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
- Conversion faults and stale pedestals counted per converted column in the
  core of both builds, and flagged in the continuous frame header and in the
  end-of-event word of the chain record.
- Read-only status of the free columns, the accept-queue level and the train
  phase.
- Trigger primitives in the continuous build: the time over threshold of
  every discriminator pulse in core cycles, a per-channel offset, four cells
  with a programmable map and thresholds, 14-bit saturating sums compressed
  to 7 bits, and one word per bunch on `o_tp_data` at a latency of 38 to 63
  bunches, read from a tagged result array so that the latency is the same
  after every reset and a change acts at once.
- Fine time stamps in the continuous build: `gr_fine` reads the 64 hit
  registers and the bunch reference register of an interpolator (a DLL of
  32 taps per core period) one per core cycle, decodes the taps with one
  bubble tolerated at each transition, extends the latched coarse count,
  places each hit in its bunch with a guard of one core period on both
  sides of the bunch edge, and keeps the stamps of every column in a
  2,048 × 12 RAM with valid bits and column owners. `FINE_CTRL.TIME_SRC`,
  carried with each event, selects the stamp or the Wilkinson time. In
  interpolator mode the time run is skipped and a column is drained only
  after its bunch is complete. A missing stamp reads 0x800 and flags the
  event, and lock losses and lost stamps are counted.
- Automatic gain selection in both builds: `GAIN_CTRL`, carried with each
  event, selects EXTERNAL (the analog half's gain, as before), AUTO, HIGH or
  LOW. In the three dual modes both charge samples of a cell are converted
  in one charge run (`o_rd_dual`, `i_cmp_low`), and the drain picks the
  gain of each channel: AUTO takes the low gain when the high-gain
  comparator timed out or its code reached the switch level. The frame and
  the train map keep their sizes, the gain bit names the gain of the code,
  the column words and the chain's data words carry the mode, pedestals and
  thresholds follow the picked gain, a statistics run can measure either
  gain in AUTO, and `CNT_GAIN_LOW` counts the low picks.
- Readback signatures and upset counters in both builds: every triplicated
  register reports a disagreement of its copies, counted in `CNT_SEU_REG`
  and `CNT_SEU_SHADOW`, the shadows are compared with their registers
  outside the window between a write and the next boundary (`SHADOW_ERR`),
  and two walkers compute zlib's CRC-32 of the 40-byte register image one
  byte per bunch clock (`REG_CRC`) and of the pedestal tables and, in the
  continuous build, the trigger-primitive settings one byte per core cycle
  (`gr_tabcrc`, `TAB_CRC`), through scan ports at the lowest priority. With
  `CRC_CTRL` set, a fault is declared only when two passes in a row give
  the same value that differs from the reference (`REG_CRC_REF`,
  `TAB_CRC_REF`), a change of an image suspends its compare until the
  reference is written again, and faults are flagged and counted.
- A soft reset of either clock domain alone, through a handshake that clears
  both sides of every crossing together. Every asynchronous FIFO ends in a
  registered read side. The events a soft reset loses are counted from the
  gaps in the event numbers, and the first frame after them carries the
  soft-reset flag.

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
undriven or multiply driven nets, runs the formal proofs and the planted
faults of their simulator twins, measures line and branch coverage, and runs
the mutants of the units listed in `MUTANT_UNITS` with the equivalence
proofs of their survivors. The Verilator runs of `make ci` are those of the
coverage step, which builds every testbench in Verilator, so `make test` is
called there with `TEST_VERILATOR=0`. The coverage step runs every line of
every unit's `tests.txt` except the top-level runs listed in
`dv/simulator_only.txt`, which run in the simulator alone (in `make test`)
because they reach no line, branch or cover point that the other runs miss.
With any run left out, the step fails unless every line and branch outside
the exclusions is reached and every cover point is counted. Give
`SIMULATOR_ONLY=` to run every line in Verilator. A run whose line gives
`+random_state=MODULE` starts from random values in both simulators. The
simulator draws every register of `MODULE` from the run's seed, and the
Verilator build draws every register and memory of the testbench and the
design from it (`+verilator+rand+reset+2` with `+verilator+seed+`). These
runs pass through default arms of state machines before the first reset
edge, so the coverage step judges whether an exclusion still holds on the
runs that start from reset alone. The runs left to the simulator are, of
`cont_top`: smoke, tp_reset_traffic, stats_abort, ped_stats,
stats_table_write, suppression, throttle, overflow, fcmd_errors,
sreset_bunch, sreset_core, reset_traffic, bcid_wrap, window_3, loss_short,
latency_1, latency_128, latency_255, overlap, blind, trigger, first_bunch,
first_sreset_bunch, first_sreset_core, sreset_bunch_accepts,
sreset_core_accepts, ecr_sreset, tp_random, tp_drift, tp_mask,
tp_sreset_bunch, tp_burst, fine_random, fine_burst, fine_clear_edge,
fine_full_reg, fine_sreset_core, fine_reset, gain_suppression, resolution,
gain_random, gain_sreset_core, fine_contention, gain_modes, gain_interp,
gain_overflow, cmp_errors, gain_sreset_bunch and the 14 runs sig_*; of
`train_top`: smoke,
full, stats_mask, cmp_faults, status, sreset_core, saturation, suppression,
wrong_phase, no_map, sreset_bunch, sreset_acq, sreset_conv, reset_traffic,
long, sreset_flag_bunch, sreset_flag_core, gain_sreset, aq_level,
hold_limit, first_access, gain_full, resolution and the 12 runs sig_*. The
unit runs of `cfg` and `tabcrc` reach the lines of the readback signatures
that the top-level signature runs reach. The model outputs of the
top-level runs are written once into `build/models` and shared by both
simulators, the Verilator testbenches are compiled at `-O1`, and Verilator's
runtime library is compiled once per call of the runner
(`scripts/runtime_cache.sh`). The steps run side by side in one make
jobserver of `JOBS` slots (one per core unless you give `JOBS`). The unit
runner, the model hooks, the compiler runs of the Verilator builds, the
proofs and the mutant runs take a slot for each job they start, so `JOBS`
bounds the whole run. Each step writes its output to `build/ci/<step>.log`
and prints a line when it starts and when it ends, with its result, wall
time and processor seconds. A failed step does not stop the others, and at
the end `make ci` prints the log of every failed step and fails. On this
project's machine (eight cores, 23 GiB) the last `make ci`, run by
`.ci/run` on a clean clone with an empty `HOME`, took 3,356 s and 25,716
processor seconds on eight slots (coverage 13,189, test 9,255, formal
2,092, mutant proofs 507), against 3,190 s and 23,542 processor seconds in
the run before. It failed only the coverage step, whose instrumented runs
`cfg/cont_all`, `cfg/cont_random_start`, `train_top/drop_cut` and
`train_top/drop_full` ended at the 600-second limit that applied then. The
limit of those runs is now 1,500 seconds (`COVERAGE_RUN_LIMIT`), and
`drop_full` and `drop_cut` (746 and 1,030 processor seconds in Verilator)
are left to the simulator. With that, the two `cfg` runs (667 and 660
processor seconds) passed alone, and the coverage merge of their data with
the rest of that run passed.
`make ci JOBS=2` was started
once on a fresh clone of commit 4fe6858, before the readback signatures,
and was stopped before it ended, so no two-slot total is given. The figure
is over the processor-time limit (see Known issues). `make help` lists the
other targets, and `tools/README.rst` names the tool behind each step.

These targets run outside CI, because they take longer or need more than the
checks above:

| Target | What it runs |
|---|---|
| `make synth` | synthesis of one top at the slow corner (`SYNTH_TOP=gr_train_top` for the train top) |
| `make pnr` | synthesis, place and route under the stock OpenROAD-flow-scripts, the report check and the equivalence proof of the routed netlist, for both tops |
| `make gates` | `cont_top/smoke`, `cont_top/fine_random`, `cont_top/gain_random`, `cont_top/sig_load`, `train_top/smoke` and `train_top/sig_resets` on the synthesized netlists, started from unknown values (a case that upsets or flips state by its RTL name fails there) |
| `make model` | the Murphi models (Debian package `rumur`) |
| `make loss`, `make stats-k10`, `make train-full` | the long target runs |
| `make conv-time`, `make fine-bounds` | the column period at the top for both time sources and in AUTO, and the bounds of the fine time stamps |

To run one unit, give its folder under `dv/units/`:

```
make test-unit UNIT=fcmd
make test-unit UNIT=fcmd RUNS=all,random_2
```

Each line of the unit's `tests.txt` is one run (`<run-name> <tb-top> <seed>
[+plusargs...]`), built from the unit's `files.f`. A run passes when the
simulator exits with 0 and its log holds a PASS line and no FAIL line. Logs are
written to `build/test/<unit>/<run-name>.log`. The runner prints the wall time
and processor seconds of every run, build and model hook. A run that takes
more than 600 processor seconds (`SIM_TIMEOUT` for the simulator, 1,500 for
the instrumented runs of `make coverage`, `COVERAGE_RUN_LIMIT`), or four
times as long in wall time, fails as a time-out. The limit counts processor
time, so that a loaded machine does not stop a run that a free one finishes. Give `BUILD=build/<name>` to
keep your outputs apart from other runs in the same tree. A unit folder may
also hold an executable `prepare`, which is run first with `build/test/<unit>`
as its argument, to generate files that the testbench includes. It may also
hold an executable `models`, which writes the reference outputs that its
runs read. It runs beside the builds and before the first run.

A run listed in `dv/known_issues.txt` as `<unit>/<run-name>  <reason>` is
reported as KNOWN-FAIL and does not fail the target. Use `<unit>/verilator` for
a unit whose Verilator build or run is known to fail, and
`<unit>/verilator/<run-name>` for one Verilator run. The list is empty at
present.

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| Conversion time per column at `gr_wilk`, R = 8 / 9 / 10 / 11 / 12 | 743 / 1,255 / 2,279 / 4,327 / 8,423 core cycles | at most 743 / 1,255 / 2,279 / 4,327 / 8,423 (specification) | `make test-unit UNIT=wilk RUNS=measure_cont` |
| Column period at the top, single-column events back to back, 64 channels, every comparator timing out, Wilkinson time, R = 8 / 9 / 10 / 11 / 12 | 744 / 1,256 / 2,280 / 4,328 / 8,424 core cycles (one cycle per event for its EVENT entry) | at most 744 / 1,256 / 2,280 / 4,328 / 8,424 (specification) | `make conv-time` (outside CI) |
| Same, interpolator as time source | 412 / 662 / 1,174 / 2,198 / 4,246 core cycles | at most 470 / 726 / 1,238 / 2,262 / 4,310 (specification) | `make conv-time` |
| Same in AUTO, both charge samples converted and neither gain's comparator firing, Wilkinson time | 744 / 1,256 / 2,280 / 4,328 / 8,424 core cycles | at most 744 / 1,256 / 2,280 / 4,328 / 8,424 (specification) | `make conv-time` |
| Conversion time per column with the interpolator as time source, 64 channels at full scale, bunch already complete, R = 8 / 9 / 10 / 11 / 12 | 465 / 721 / 1,233 / 2,257 / 4,305 core cycles | at most 469 / 725 / 1,237 / 2,261 / 4,309 (specification) | `make test-unit UNIT=wilk RUNS=interp_measure` |
| Fine time stamps at `gr_fine`, worst edge to write at the store's write port and worst read age: a burst of 128 guard writes while the drain reads back to back (`burst_guard`), and six such bursts led by queued guard writes at the load limit (`drain_back_to_back`) | edge to write 273 and 303 core cycles, read age 212 and 236 cycles | about 320 and at most 480 (plan) | `make fine-bounds` (outside CI; both runs are also in CI) |
| Fine time stamps at the top, same figures: four bursts of 128 guard writes while queued drains run back to back and the uplink reads frames from the shared derandomizer port (`cont_top/fine_contention`) | edge to write 260 core cycles, read age 199 cycles | about 320 and at most 480 (plan) | `make fine-bounds` (outside CI; the run is also in CI) |
| Ramp reset and settle per run | 82 cycles | at most 120 | `make test-unit UNIT=wilk RUNS=measure_cont` |
| Pedestal mean, 1,024 events, rms 0.5 to 20 LSB | worst 0.031 LSB from NumPy | 1/16 LSB | `make test-unit UNIT=ped RUNS=precision_cont` |
| Pedestal rms, same runs | worst 0.062 LSB from NumPy | 1/8 LSB | `make test-unit UNIT=ped RUNS=precision_cont` |
| Pedestal statistics over 1,024 events at the top, read back through I2C and the indirect window | every entry within the specification's bounds of NumPy | pass | `make stats-k10` (outside CI) |
| Accepts losing data: 10-bit conversion, latency 128, one bunch in ten with a hit, 100 kHz Poisson accepts, 2,070,577 bunches, Wilkinson time | 0 of 4,978 | below 0.1 % | `make loss LOSS_RUNS=wilkinson` (outside CI; `make loss` makes the four runs of this table one after the other) |
| Trigger-primitive link in the same run, a TOT on every hit, latency 40 | 0 closures lost, 0 of 2,070,561 words differing from the model (200,106 of them with sums) | 0 and 0 | `make loss` |
| Same load with the interpolator selected, 2,084,217 bunches, a leading edge at sub-nanosecond resolution on every hit | 0 of 4,997 accepts lost; 6,468 of 6,468 hit channel words of converted columns stamped, none more than one unit from the model (all exact), none at 0x800; the fine counters read 0 as the model predicts | below 0.1 %, every hit stamped, within one unit | `make loss LOSS_RUNS=interp` |
| Trigger-primitive link in the interpolator run | 0 closures lost, 0 of 2,084,201 words differing from the model | 0 and 0 | `make loss LOSS_RUNS=interp` |
| Same load in AUTO, 2,084,837 bunches, both charge samples of every cell, a quarter of the hits past the high gain's full scale, `SWITCH` at 0xB40, Wilkinson time | 0 of 5,064 accepts lost; 3,017 of 324,096 converted channels picked low (`CNT_GAIN_LOW`, equal to the model's count); 0 of 349,416 words differing from the model, every frame compared | below 0.1 %, 0 words differing | `make loss LOSS_RUNS=auto` (105 minutes on the shared machine) |
| Trigger-primitive link in the AUTO run | 0 closures lost, 0 of 2,084,821 words differing from the model (200,070 of them with sums) | 0 and 0 | `make loss LOSS_RUNS=auto` |
| Captures of both comparator banks against the stored values in the AUTO run | 648,192 high-gain and 324,096 low-gain captures, none off by more than one LSB | within one LSB | `make loss LOSS_RUNS=auto` (checked in every top-level run) |
| Same load as the Wilkinson run with both signature compares enabled after the references are written, 2,137,437 bunches | 0 of 4,978 accepts lost; no fault declared (`CRC_STATUS` 0, the five counters of the feature 0, `REG_CRC` and `TAB_CRC` equal to their references at the end); the pass counts advance in every one of 9 intervals as the model predicts, `REG_CRC_PASSES` by 150 and `TAB_CRC_PASSES` by 48 or 49 over 6,000 bunches | below 0.1 %, no fault, passes advancing | `make loss LOSS_RUNS=checks` (14 minutes on the shared machine) |
| Trigger-primitive link in the run with both compares | 0 closures lost, 0 of 2,123,637 words differing from the model | 0 and 0 | `make loss LOSS_RUNS=checks` |
| Register signature pass | 40 bunch clocks in each of 3,192 passes (`gr_cont_top`, 1 µs) and of 1,241 passes (`gr_train_top`, chip 0, 8 µs) | 40 bunch clocks (specification) | `make test-unit UNIT=cont_top RUNS=sig_pass_times`, `make test-unit UNIT=train_top RUNS=sig_pass_times` |
| Table signature pass with the table port idle | worst 1,166 core cycles over 952 passes (`gr_cont_top`), 582 over 6,552 passes (`gr_train_top`) | at most 1,200 and 620 (specification) | same runs |
| Table signature pass at full readout load with a statistics run in progress: every channel hit once per column period at 8 bits with the stream reading pedestals (`gr_cont_top`), and a full train of 16 columns converted at 8 bits (`gr_train_top`) | worst 1,167 core cycles over 101 passes (`gr_cont_top`), 583 over 21 passes (`gr_train_top`); the scan needs the port once for every 8 bytes, so the stream seldom delays it | a few column periods (specification) | same runs |
| Double upset of a register bit to `REG_CRC_ERR`, both compares enabled | 108 bunch clocks (`gr_cont_top`, `BC0_OFFSET`); 118 bunch clocks for the worst byte phase at `gr_train_top` (`LATENCY` upset just after its byte is read), 96 to 114 for the others | within three passes, 120 bunch clocks (specification) | `make test-unit UNIT=cont_top RUNS=sig_double_reg`, `make test-unit UNIT=train_top RUNS=sig_pass_times` |
| Double upset of a shadow bit to `SHADOW_ERR` | 2 bunch clocks in both builds | within three bunch clocks (specification) | `make test-unit UNIT=cont_top RUNS=sig_double_shadow`, `make test-unit UNIT=train_top RUNS=sig_double` |
| Trigger-primitive latency from a hit's bunch to its word | equal to the programmed L in every `tp_*` run, across `i_rst_n` and both soft resets | equal to L | `make test-unit UNIT=cont_top` (in CI) |
| Smallest legal trigger-primitive latency (F + 3) | 38 bunches (0.95 µs), 72,175 words at L = 38 across `i_rst_n` and both soft resets | at most 40 bunches (1 µs) | `make test-unit UNIT=cont_top RUNS=tp_min_latency` |
| Burst of one closure from every channel in one bunch, default map | no closure lost in 6 bursts (`CNT_TP_LOST` reads 0) | none lost | `make test-unit UNIT=cont_top RUNS=tp_burst` |
| Train conversion, full memory of 16 columns × 36 channels at 12 bits, every comparator near full scale, fall of `i_start_conv_n` to fall of `o_chip_sat` | 135,523 core cycles (worst of four chips) | at most 139,000 | `make train-full` (also `train_top/full` in CI) |
| Train readout of a full map, token to `o_end_readout` | 18,736-bit record, 18,738 bunch clocks (3.75 ms at 5 MHz) | within 4 ms (20,000 bunch clocks) | `make train-full`, `make test-unit UNIT=dchain RUNS=full_map` |
| Train conversion of a full memory in AUTO, charges spanning both gains, same measure | 135,524 core cycles (worst of four chips) | at most 139,000 | `make train-full` (also `train_top/gain_full` in CI) |
| Train readout of the full map converted in AUTO | 18,738 bunch clocks (3.75 ms at 5 MHz) | within 4 ms (20,000 bunch clocks) | `make train-full` |
| Worst setup slack of `gr_cont_top`, core clock 384 MHz, ASAP7 slow corner with RAM macros | +15.4 ps (placement flag in `gr_fine_hist`) | 0 or more | `make synth` (outside CI) |
| Worst setup slack of `gr_cont_top`, bunch clock 40 MHz, same run | +2,215.1 ps | 0 or more | `make synth` |
| Cells of `gr_cont_top` after synthesis | 175,997 (38,764 registers, two fakeram7_256x34, two fakeram7_128x64, one fakeram7_2048x39) | --- | `make synth` |
| Worst setup slack of `gr_train_top`, core clock 384 MHz, same corner | +365.2 ps (ramp range register of `gr_wilk`) | 0 or more | `make synth SYNTH_TOP=gr_train_top` (outside CI) |
| Worst setup slack of `gr_train_top`, bunch clock 5 MHz, same run | +2,293.5 ps | 0 or more | `make synth SYNTH_TOP=gr_train_top` |
| Cells of `gr_train_top` after synthesis | 64,156 (15,997 registers, three fakeram7_256x34, two fakeram7_128x64) | --- | `make synth SYNTH_TOP=gr_train_top` |
| Triplicated registers kept after synthesis | 706 bits in three copies each in `gr_cont_top`, 683 in `gr_train_top` (640 and 617 before the readback signatures added `CRC_CTRL` and both references) | three copies | `make tmr-check` after `make synth` (add `SYNTH_TOP=gr_train_top` for the train top) |
| RTL line coverage over every unit run in Verilator but those of `dv/simulator_only.txt` | 100 % (3,831 of 3,831, after the exclusions with their reasons in `dv/coverage_exclusions.txt`), from the last whole CI run | 90 % | `make coverage` (in CI) |
| RTL branch coverage, same runs | 100 % (1,469 of 1,469) | 90 % | `make coverage` |
| Cover points of the test plan, corner cases at both tops included | 296 of 296 reached, same data counted again with the 15 points of the configuration unit's signature runs added to the plan, among them one for every run case of the fine time stamps at the top, the gain selection points of both tops and of the conversion and configuration units, and 28 points of the readback signatures in the `cfg`, `tabcrc`, `tp` and `xdom` runs | all | `make coverage` |
| Formal proofs: FIFO order and no loss, column states, soft-reset handshake, column release and streaming, one chain driver and a bounded end-readout | 6 of 6 proved unbounded, 1 to 129 s each | all proved | `make formal` (in CI) |
| Formal proofs: events in accept order with consecutive numbers, 4-slot accept queue, 2-entry overflow FIFO, latency up to 3, window up to 1 | proved unbounded (k-induction), 1,457 s in the last `make ci`, 1,456 s in the one before | proved | `make formal` |
| Formal proofs: events in accept order with consecutive numbers, 16-slot accept queue and 8-entry overflow FIFO as built | proved to depth 10 from reset (38 s) and to depth 54 from a full accept queue (45 s), bounded | proved | `make formal` |
| Formal proof of the trigger-primitive link at full size: one word per bunch, a data word only from the entry tagged t − L and never twice, the BCID of its bunch | proved unbounded (k-induction), 2 to 10 s | proved | `make formal` |
| Formal proof of the fine stamp store with its placement and completion, 2 columns, 2 hit registers, a write queue of 4: a stamp goes only into a column its bunch owns, an entry is valid only if written after the column's last message, and no stamp is written into a column after its drain has read it | proved unbounded (k-induction), 396 s on a loaded machine | proved | `make formal` |
| Formal proof of the conversion drain at 2 channels: the charge is the code of the bank that the gain bit names, the pick follows the rule of each mode over every code and flag value, the flags follow the picked gain, and the low-gain count follows the low picks of AUTO | proved unbounded (k-induction), 3 s | proved | `make formal` |
| Formal proof of the triplicated register with its group's upset count, 2 registers of 3 bits, upsets of any bits at any edges but never of two copies of one bit at once: the voted value is always the written one, a write loads all three copies, the copies disagree exactly in the bunch clock after an upset, and the group counts once for each edge with upsets, in the third bunch clock (the OR, the two flops and the counter step are a model in the harness) | proved unbounded (k-induction), 1 s | proved | `make formal` |
| Formal proof of the signature compare at 32 bits, every input free: a pass equal to the reference or after a right pass never declares a fault, two compared passes in a row with the same wrong value always declare, a fault counts only on the change from matching to faulty, and a resume or a cleared enable forgets the previous pass | proved unbounded (k-induction), 1 s | proved | `make formal` |
| Formal proof of the train map reader at 2 channels and 2 columns: one eof word per map, the words in map order, no RAM read after the rise of the chain's drop, and the end word of a cut map within 4 edges with the FIFO ready | proved unbounded (k-induction), 12 s in the last `make ci` | proved | `make formal` |
| Planted faults caught by the simulator twins of the proofs | 38 of 38, in 46 s in the last `make ci` | all | `make formal-faults` (in CI) |
| Layout of `gr_cont_top` at full size: cells without fill, area of cells and macros, utilization | 200,541 cells, 31,417.7 µm², 42.6 % | --- | `make pnr` (outside CI) |
| Layout of `gr_train_top` at full size, same figures | 72,230 cells, 11,818.9 µm², 42.3 % | --- | `make pnr` |
| Routed nets and router DRC violations of each top | every net routed (193,749 and 69,977), 0 violations | all routed, 0 | `make pnr` |
| Worst slack of `gr_cont_top` at the slow corner (WC), core clock setup / hold, bunch clock setup / hold | +702.0 / +42.4 ps, +2,181.5 / +53.1 ps | 0 or more | `make pnr` |
| Worst slack of `gr_cont_top` at the fast corner (BC), same order | +776.7 / +14.4 ps (pipeline of the pedestal table read in `gr_ped`), +2,405.5 / +14.2 ps (`o_sda_oe`) | 0 or more | `make pnr` |
| Worst slack of `gr_train_top` at the slow corner (WC), same order | +799.1 / +44.5 ps, +2,271.0 / +50.7 ps | 0 or more | `make pnr` |
| Worst slack of `gr_train_top` at the fast corner (BC), same order | +1,307.4 / +9.8 ps (write enable of a train map RAM in `gr_evb`), +2,448.6 / +16.5 ps | 0 or more | `make pnr` |
| Hold buffers of `gr_cont_top`, in all, then by the path each pads: to outputs (all on the bunch clock, each stable for 1 ns after the edge) / core registers and RAMs / bunch registers / from inputs (the interpolator data, held 150 ps) | 6,997 (3.5 % of the cells): 6,121 / 443 / 0 / 433 | --- | `make pnr` |
| Hold buffers of `gr_train_top`, same figures | 2,543 (3.5 % of the cells): 2,331 / 212 / 0 / 0 | --- | `make pnr` |
| Routed netlist of each top against its RTL, RAM macros compared at their pins | proved equal, `gr_cont_top` in 148 s and `gr_train_top` in 37 s | proved | `make pnr` (`make equiv` alone) |
| Synthesized netlists from unknown values: `cont_top/smoke`, `cont_top/fine_random`, `cont_top/gain_random`, `cont_top/sig_load` (both compares enabled under readout load) and `train_top/smoke` and `train_top/sig_resets` (both compares enabled, each reset in mid-pass) against the model, control, link and interpolator outputs known after the minimum reset | all six pass on the netlists of the present RTL | pass | `make gates` (outside CI) |
| Murphi models: column ownership, crossing clear, token chain with the drop of a cut map ahead of the next map | 3 of 3 with no error found, 265 s for the three on a loaded machine | no error within 5 minutes each | `make model` (outside CI) |

## Verification

- Unit testbenches for every unit and for the crossings and cells, each with
  its own model written from the specification (`dv/units/*`). The units with
  train logic test it in the train build. The trigger-primitive sums unit
  `gr_tp` has a cycle model of its own that checks every array write and
  every lost-closure count (`dv/units/tp`), and the link `gr_tplink` is tested
  with random latency, enable and reset changes (`dv/units/tplink`).
- The continuous top-level testbench (`dv/tb`, `dv/units/cont_top`) replays
  stimulus files through bus-functional models of the discriminators, the
  analog memory, the comparators (driven by the ramp range output), the fast
  command source, the I2C master and the receivers of both links, and
  compares every frame and every trigger-primitive word with the Python
  reference model (`dv/model`). Its 87 runs include throttle, fast command
  errors, double errors before and inside each soft reset's handshake, a
  sustained overload that refills the overflow FIFO, each soft reset alone
  in traffic and with an accept in every bunch of its handshake, ECRs around soft resets, `i_rst_n` in traffic, a random
  start state, an accept, a hit and an
  I2C START in the first bunch after each reset, vetoes, BCID wraps and
  resyncs in the window, resolution changes in flight, comparator faults,
  window 3, truncation, suppression, and pedestal statistics runs read back
  through the indirect window, aborted and overlapped by table writes. Ten of
  them enable the trigger-primitive link: random traffic with accepts (also
  with `i_rst_n` in it and with a drifted core clock), saturated TOTs and
  offsets, lost closures, every channel in one cell, latency and enable
  changes, masks, and each soft reset. Every run ends by reading the
  counters, and the status registers are read in traffic and at rest.
- The train top-level testbench (`dv/units/train_top`) puts four
  `gr_train_top` on one chain and one I2C bus with a DAQ model, checks that
  at most one chip drives the line in every bunch clock, and compares each
  chip's record bit by bit with the train model, the fault flags of the
  end-of-event word included. Its 44 runs cover random
  trains, a full memory, saturation with a veto in the bunch of a new hit,
  comparator faults, resolution changes between trains, suppression, the hold
  limit, trains converted while the last chip still drops the rest of a
  cut map and tokens a few bunch clocks after the fall of `o_chip_sat`
  (directed, at random with soft resets, and full memories behind cut maps
  of 10 to 16 columns), maps cut at every point of the map and followed at
  once by the next train,
  wrong-phase edges,
  chips without a map, each soft reset alone in every phase (also while the
  conversion waits for `ADC_SETTLE`) and while a chip holds the token, `i_rst_n` in a train, a random
  start state, first-bunch accesses, a 5,000-bunch train across the BCID
  wrap, the status registers read in every train phase, and the statistics
  mask above the 36 channels. The fault counters and the lost-train count
  are read back through I2C.
- The fine time stamps are tested at three levels. The `gr_fine` unit
  testbench (`dv/units/fine`) plays the interpolator at exact edge times,
  with DLL skew, bubbles, clears, full registers and lock losses, and
  checks every stamp exactly against its own model, the completion of every
  column and the counters, also under a load above the specified limit. The
  `wilk` runs `interp_*` check the charge-only conversion, the wait for
  completion (the case of DR-44), the stamp reads with lost port turns and
  the 0x800 code. The continuous top runs `fine_*` replay stimulus with edge
  times at sub-nanosecond resolution through an interpolator model and
  compare every channel word with the Python model, the stamp within one
  unit: random traffic with accepts, hits within a core period of a bunch
  edge on both sides, a burst on every channel inside the guard, edges just
  after a clear and on a full register, lock loss and relock, `TIME_SRC`
  changed both ways with events in flight, latency 1 with back-to-back
  drains, each soft reset alone, `i_rst_n` in traffic, a random start state
  and the trigger-primitive link enabled as well. Every run ends by reading
  the new counters.
- Automatic gain selection is tested at four levels. The `wilk` runs
  `gain_*` check the dual charge run, `o_rd_dual`, the pick at every
  resolution one code below, at and above the switch level, the flags, the
  low-gain count, aborts and the interpolator mode against the unit's
  model; the `ped` runs `gain_*` check pedestals by the picked gain, the
  statistics rule of each mode and the abort by a mode change; the `evb`,
  `dchain` and `cfg` runs check the mode fields, `GAIN_CTRL` and
  `CNT_GAIN_LOW`. At the continuous top the analog memory model holds a
  high-gain and a low-gain sample for every capture, the comparator model
  fires `i_cmp_low` with its own delay in a dual run and drives random
  levels on it otherwise, and 12 `gain_*` runs compare every frame with the
  model: the switch level at every resolution, overflows of one and both
  gains, comparator faults of each gain, each mode, random traffic in
  AUTO, mode changes in flight and with a resolution change, statistics
  runs of each gain and their abort, suppression per gain, each soft reset
  in AUTO and the interpolator with AUTO. At the train top four `gain_*`
  runs cover a full memory in AUTO, saturation, the chain with random modes
  and each soft reset. In every run of both tops a checker bound into
  `gr_wilk` compares each capture of the high-gain and the low-gain bank
  with the stored value of its sample, within one LSB, since the frames
  show only the code of the picked gain.
- The readback signatures are tested at three levels. The `cfg` runs
  `*_sig_*` check the register image against zlib, the pass length, the
  discard rule and a poll without gaps, both compares with their
  suspension, resumption and epochs, the shadow check, the upset counts
  (one per upset, two in one clock counted once, an upset just before an
  edge), the status bits, the latched reads and the saturation of the five
  counters against a model in the testbench, and the upset runs of both
  builds check one count per upset on the right counter. The `tabcrc`
  runs check the table walker with the pedestal unit against a second
  pedestal unit without the scan, so that the scan never changes its
  outputs, with the CRC of both builds' images, the pass bounds, restarts,
  the order of reports and results and the epochs. At the tops the Python
  model predicts every new register at every read, with ranges for the
  pass counts, and the testbenches upset copies of triplicated registers,
  flip table words, `gr_tp` settings, the walker's state and a message in
  the crossing, and set counters near saturation: 14 `sig_*` runs of
  `cont_top` and 12 of `train_top` cover single and double upsets, flips,
  multi-byte writes between passes, the reference written after a change,
  a poll without gaps in the train build, a statistics run, full readout
  load and each reset in mid-pass. A monitor on the ports of the walkers
  times every register and table pass and every double upset in each
  top-level run against the specification's bounds, and the two runs
  `sig_pass_times` measure the passes under full load with a statistics
  run in progress. The `cfg` runs check every counter step against their
  model and give the pass and fault figures in both builds, and the
  `tabcrc`, `ped`, `tp` and `xdom` runs check the scan ports, the write
  pulses and the table messages. Cover points count each declared fault,
  a single bad pass or result not declared, a discarded pass, each compare
  suspended and resumed, a result of an old epoch, the scan waiting behind
  each user of the table port, each counter saturated and each reset in
  mid-pass. `make loss LOSS_RUNS=checks` runs the loss load with both
  compares enabled.
- Cover points of the test plan (`dv/cover_points.txt`), among them each
  corner case of the requirements at the top of each build where it applies:
  a noise veto in the bunch of a new hit, saturation mid-train, a window
  across the BCID wrap or a resync, a resolution change with events in
  flight, and a comparator that never fires.
- Three Murphi models: the column ownership protocol, the crossing clear and
  the token chain (`make model`).
- Formal proofs at small sizes (`dv/formal`, `make formal`) of the
  asynchronous FIFO (order, nothing lost or duplicated, pointers), the column
  manager (each column in one state, freed once, progress), the soft-reset
  handshake (bounded completion, clear order), the accept stream (events in
  accept order with consecutive numbers, unbounded with a 4-slot accept queue
  and bounded at the built size), the column manager with
  the matching unit (no column both released and streamed, none streamed
  twice), three chained readout units (one driver, end-readout within the
  hold limit) and the trigger-primitive link at full size (one word per
  bunch, a data word only from the entry of its tag, never twice), and the
  fine stamp store with its placement and completion (a stamp only into a
  column its bunch owns, only after the column's valid bits are cleared,
  never after its drain), and the conversion drain (the code of the bank
  that the gain bit names, the pick of each mode over every code and flag
  value), the triplicated register (a voted value that no single upset of
  a copy changes, one count per edge with upsets) and the signature
  compare (no fault from one wrong pass, a fault from two equal wrong
  passes, counted once). The same properties run in the simulator as concurrent
  assertions (`dv/units/formal_harness`), and `make formal-faults` shows
  that each of them fails on a deliberate fault in a copy of the RTL.
- Mutants (`dv/mutants`): 90 rows across every unit, nine of them in the
  trigger-primitive units `gr_tp` and `gr_tplink`, twelve in the fine
  time stamps (seven in `gr_fine`, five on the lines that the feature added
  to `gr_wilk`, `gr_xdom`, `gr_colmgr` and `gr_evb`), eleven
  on the lines that automatic gain selection added to `gr_wilk` and its
  split files, `gr_ped`, `gr_evb` and `gr_cfg`, all eleven killed by their
  unit runs, and fifteen of the readback signatures (four in `gr_tabcrc`,
  six on the lines that they added to the files of `gr_cfg`, two each to
  `gr_ped` and `gr_xdom` and one to `gr_tp`), thirteen killed by the
  `cfg`, `tabcrc`, `ped` and `xdom` runs and two proved equivalent. Three
  more rows were drawn from the whole of `gr_cfg` for those that the
  readback signatures removed, and three from the end of a cut map in the
  map reader of `gr_evb`, all three killed by the `evb` runs. Each row is killed by its recorded test, proved equivalent
  (`make mutants-eqy`) or, for two rows, waived with its reason. CI runs
  all of them.

## Known issues

- The unbounded accept-order proof at the small size (`formal_l1m_order_small`)
  took 1,457 s in the last `make ci` and 1,456 s in the one before, against
  the 1,800 s limit of `make formal`, because its invariants place every stored
  record of the overflow FIFO behind the records beyond it that it counts.
  A machine busier than that can stop it without an answer, which fails
  the step.
- The train model takes a rise of `i_start_acq` in the bunch clock right
  after the last `o_end_readout` of the chain for a wrong-phase edge, while
  the Train phases table of the specification accepts it there (DONE is
  entered at the end-readout pulse). The drop runs therefore start the next
  train one bunch clock later, and no run checks the RTL in that bunch
  clock.
- The train model does not hold a bunch soft reset until the chip has
  passed the token, so no train run places the STOP of such a reset during
  a record that is still being read out.
- No run reaches the guard of the chain readout that keeps a cut map's own
  late header from being taken by the next record (it needs the FIFO read
  side stalled just after a release). Its assertion
  `a_late_head_dropped` in `gr_dchain` stands for it.
- The proof of the triplicated register models the OR of the copy
  disagreements, its two flops and the counter step in the harness, and
  the proof of the signature compare ends at its fault and count outputs.
  The two flops of `gr_cfg`, the status bits and the counters of
  `gr_cfg_counters` are therefore checked only by the `cfg` runs and by
  the assertion of the two flops in `gr_cfg`.
- The longest time from a double register upset to `REG_CRC_ERR` is 119
  bunch clocks for an upset of `CTRL` just after its byte is read, by the
  same count as the 118 measured for `LATENCY`. No run upsets `CTRL` twice,
  because that changes how the chip runs.
- The worst core path of `gr_cont_top` after synthesis, the placement flag
  in `gr_fine_hist`, moves between runs when unrelated logic changes. The
  last `make synth` gave +15.4 ps, and earlier runs gave from -60.6 ps to
  +128.1 ps.
- An upset of the `write` bit of a table result held in the crossing of
  `gr_xdom` turns the result into a write report, which suspends the table
  compare until `TAB_CRC_REF` is next written, with no status bit. The
  runs flip only signature bits of a held result.
- At the train top, `TAB_CRC_PASSES` is compared with the model only once,
  early in `train_top/sig_pass_times`, because later the model's earliest
  and latest counts differ by more than its 8-bit range, `REG_CRC_PASSES`
  is compared only before the first long wait of a case, and after
  `i_rst_n` in mid-run the case is
  replayed 20 bunch clocks after the release, so no access falls in the
  first bunch clock after that reset there. The `cfg` runs and
  `train_top/sig_poll` cover the first bunch clock after `i_rst_n`.
- The register image takes each byte as a read returns it, so a read
  decoder of 41 ports serves the I2C target and the walker. With the
  walker's other logic this adds about 6,700 cells to `gr_train_top`
  (`make synth`).
- `make ci` is far above its processor-time limit of 7,200 s, which a
  two-core machine needs to finish it within two hours. Its last whole run
  took 25,716 processor seconds in 3,356 s on eight slots (`make ci` by
  `.ci/run`), the runs before it 23,542 in 3,190 s and 10,903 in 1,437 s, and earlier runs while
  other jobs shared the machine took from 19,039 to 23,678.
  The best figure before the readback signatures was 14,780 processor
  seconds (`make ci`, eight slots). Leaving 16 more top-level runs to the simulator in the coverage
  step took about 1,778 processor seconds off it, the readback signatures
  added 37 unit and top-level runs, and the per-run limit of the runner now
  counts processor time, so that a loaded machine stops no run. `make ci
  JOBS=2` was started once and stopped before it ended, so no two-slot
  figure is given. After 83 minutes its formal step had passed (1,462
  processor seconds), its coverage step had built every testbench (2,358
  processor seconds) and its test step had passed 61 runs.
- The edge-to-write figure of 303 core cycles at the load limit leaves 17
  cycles to the plan's figure of about 320 (`make fine-bounds`).
- The capture check of both comparator banks has run in the simulator on
  the `gain_*` runs of both tops, on `cont_top/smoke`, `cont_top/cmp_errors`
  and `train_top/cmp_faults`, and in `make conv-time`, `make train-full` and
  the AUTO run of `make loss`. The other top-level runs and the Verilator
  builds of the coverage step have not yet been run with it.
- With unequal DLL taps a guard stamp of the earlier bunch can decode to
  340 to 342 units, past the stated range of -32 to 339. By the candidate
  rule it is not written. Its hit lies at least 7 units after the bunch
  edge at gr_trig's flops, so its column is the later bunch's, which gets
  its stamp (`cont_top/fine_edge`, `cont_top/fine_contention`).

- The proof of the fine stamp store runs at 2 columns and 2 hit registers
  (larger sizes gave no answer within 25 minutes). The 4-column, 4-register
  size with the built write queue of 8 runs only in its simulator twin
  (`fine_wide`). The proof abstracts the hit readout, the tap decode and the
  stamp values, counts a register as pending from the cycle after its
  edge, and assumes every register, stream item and marker request is
  served within 63 bunches. `make formal-faults` runs the planted faults in
  the twins only.
- Both mutant waivers are used: M035d and M054c. M054c delays the
  completion of a bunch by one cycle, which no test can see because the
  specification bounds the completion only by the 48-bunch lag.
- In the interpolator loss run every hit is a TOT pulse whose leading edge
  lies half a core period after a core edge, so that run never places an
  edge near a rising core edge, where the coarse count is chosen. The
  `fine_*` runs cover that choice.
- Hold at the fast corner passes by only 14.2 ps in `gr_cont_top` and
  9.8 ps in `gr_train_top` (into the write enable of a train map RAM),
  close to or just under the hold repair margin of 10 ps (`make pnr`). The router leaves about
  14 ps after global routing, and the extracted figures after detailed
  routing come out lower. Earlier layouts passed by as little as 4.9 ps,
  and one missed by 1.8 ps on `o_tp_data[21]`, so another layout can miss.
- That the fine time stamps add nothing to `gr_train_top` rests on its
  register names and counts against a synthesis without them (53,712 cells
  before, 53,700 after). A proof of the new train netlist against the older
  RTL gave no answer within its 1,500 s budget.
- With the fine time stamps, completion of a bunch can lag the bunch count
  by up to 48 bunches at loads within the specified limit (`fine/column_reuse`,
  where one column is completed by that bound). In interpolator mode with a
  short latency a conversion then waits for it.
- A bunch whose reference edge is missing makes the next bunch lose its
  hits in the guard before its own edge (specified, `dv/units/fine`).

- A leading edge in the tagging window just after a rising bunch edge is
  always tagged with its own bunch in simulation, because the RTL has no
  clock-to-output delay. The runs accept the previous bunch there, as the
  specification allows (eight such edges in `tp_energy`), but only the
  model's self-test (`dv/model/test_tp_model.py`) exercises that choice.
- The tagging window is stated at the pins, while the constraints bound the
  bunch count's Gray path without clock latency, so the bunch clock's
  insertion delay can shift the window in silicon by a few hundred
  picoseconds.
- No formal proof covers `gr_tp` itself (no closure added into a finalized
  slot). Its cycle model in `dv/units/tp` checks every array write.
- The top-level check of lost trigger-primitive closures accepts a range of
  counts when many channels of one cell are busy, because the round-robin
  order depends on the cell's state. The exact count and error bits are
  checked only by the `tp` unit runs.
- No top-level run places a train's conversion start inside a soft-reset
  handshake. The `l1m` unit runs cover that case.
- The simulator twin of the accept-order proof never reaches the clear of a
  `soft_reset` flag already stored in the accept queue, so a fault there is
  caught only by the unbounded proof at the small size (`make formal`).
- The finalization age of 35 bunches leaves 7 core cycles between the latest
  possible add (64 saturated pulses in one cell) and the finalization of its
  bunch at the nominal 9.6 core cycles per bunch (`make test-unit UNIT=tp`).
  A core clock slower than about 9.3 cycles per bunch would lose that margin.
- The equivalence proof rejects a changed routed netlist far more slowly
  than it proves an unchanged one: a copy of the routed `gr_cont_top` with
  one gate changed was rejected after 947 s, against 88 s for the unchanged
  copy (`doc/verification.rst`, Negative control). The change is run by
  hand, not by `make pnr`.
- At the fast corner the platform's Liberty has no timing for the A to Y
  arcs of XOR2x1, XOR2x2 and XNOR2x2, so the router skips those arcs there.
- The mutant M035d (reset value of `col_keep_r` in `gr_evb_writer`) is
  waived: it differs only in states that no legal stream reaches, which the
  equivalence proof cannot show.
