#!/usr/bin/env python3
# Column conversion time stimulus

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gen_fine_cases import Interpolator  # noqa: E402
from gen_gain_cases import gain_ctrl  # noqa: E402
from gr_model import CHANNELS, GAIN_AUTO, run_model, write_outputs  # noqa: E402
from gr_stim import Scenario, column_bunches  # noqa: E402

LATENCY = 20
RESOLUTIONS = range(8, 13)
TIME_SOURCES = (("wilkinson", 0), ("interp", 1))

# AUTO blocks, after every block above, with the Wilkinson time
AUTO = "auto"
AUTO_SWITCH = 0xF00

# Columns accepted back to back in each block; the period is taken between the later ones
COLUMNS = 5

# Bunches after the RESYNC of a block before its first hit
SETTLE_BUNCHES = 100

# A stored value above full scale at every resolution, so every comparator runs the whole ramp and times out
NEVER = (5000.0, 0.5)


def block(scenario, interpolator, bunch, resolution, source, dual=False):
    """One column per bunch for COLUMNS bunches, no comparator firing in either run, each accepted.

    A dual block converts both charge samples, and neither gain's comparator fires either.
    """
    writer = scenario.writer
    stop = writer.write(bunch, "RESOLUTION", resolution) + 20
    stop = writer.write(stop, "FINE_CTRL", source) + 100
    if dual:
        stop = writer.write(stop, "GAIN_CTRL", gain_ctrl(GAIN_AUTO, AUTO_SWITCH)) + 100
    writer.command(stop, "RESYNC")
    first = stop + SETTLE_BUNCHES
    for index in range(COLUMNS):
        hit = first + index
        channel = interpolator.free_channels(hit, 1)[0]
        interpolator.pulse(hit, channel, scenario.rng.randint(3000, 18000), 3000, flips=0)
        for stored in range(CHANNELS):
            if dual:
                writer.amdual(hit, stored, NEVER, NEVER, NEVER)
            else:
                writer.amem(hit, stored, NEVER, NEVER)
        scenario.accept(hit + LATENCY)
    return first + LATENCY + COLUMNS * column_bunches(resolution) + 300, first + LATENCY


def generate(seed, command):
    scenario = Scenario("column conversion time, both time sources and AUTO", command, seed)
    interpolator = Interpolator(scenario)
    start = scenario.prologue([("LATENCY", LATENCY)])
    plan = []
    bunch = start
    for resolution in RESOLUTIONS:
        for name, source in TIME_SOURCES:
            bunch, accepted = block(scenario, interpolator, bunch, resolution, source)
            plan.append((resolution, name, accepted))
    for resolution in RESOLUTIONS:
        bunch, accepted = block(scenario, interpolator, bunch, resolution, 0, dual=True)
        plan.append((resolution, AUTO, accepted))
    interpolator.epilogue()
    return scenario, plan


def main():
    parser = argparse.ArgumentParser(description="Generate the conversion time stimulus")
    parser.add_argument("--seed", type=int, default=80)
    parser.add_argument("--out", required=True, help="stimulus file")
    parser.add_argument("--model-out", required=True, help="folder of the model outputs")
    args = parser.parse_args()

    command = f"dv/model/gen_conv_time.py --seed {args.seed}"
    scenario, plan = generate(args.seed, command)
    size = scenario.writer.save(args.out)
    print(f"gen_conv_time: {len(plan)} blocks of {COLUMNS} columns, {size} bytes in {args.out}")
    ideal, estimate, comparison = run_model(args.out)
    write_outputs(args.model_out, args.out, ideal, estimate, comparison, False)

    # The plan gives each block's resolution, time source and first accept, for the period script
    with open(os.path.join(args.model_out, "plan.txt"), "w") as handle:
        handle.write("# resolution time_source first_accept_bunch columns\n")
        for resolution, name, accepted in plan:
            handle.write(f"{resolution} {name} {accepted} {COLUMNS}\n")

    failures = []
    if len(ideal.events) != len(plan) * COLUMNS:
        failures.append(f"{len(ideal.events)} frames in the model, expected {len(plan) * COLUMNS}")
    sources = dict(TIME_SOURCES, **{AUTO: 0})
    for index, (resolution, name, _accepted) in enumerate(plan):
        for event in ideal.events[index * COLUMNS:(index + 1) * COLUMNS]:
            source = (event.words[0] >> 27) & 1
            range_code = (event.words[0] >> 24) & 7
            mode = (event.words[2] >> 26) & 3
            if range_code != resolution - 8 or source != sources[name] or (mode == GAIN_AUTO) != (name == AUTO):
                failures.append(f"an event of the {name} block at {resolution} bits converts at "
                                f"{range_code + 8} bits with time source {source} in gain mode {mode}")
    for failure in failures:
        print(f"FAIL: gen_conv_time: {failure}")
    if failures:
        return 1
    print(f"PASS: gen_conv_time ({len(ideal.events)} frames)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
