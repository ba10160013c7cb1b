#!/usr/bin/env python3
# Loss-rate stimulus

import argparse
import collections
import math
import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gen_fine_cases import SPACING, Interpolator, tot_edge_clear  # noqa: E402
from gen_gain_cases import FrontEnd, channel_words, column_modes, gain_ctrl  # noqa: E402
from gen_sig_cases import (  # noqa: E402
    enable_checks,
    feature_field,
    read_feature,
    read_passes,
    read_register_signature,
    register_signature,
    table_signature,
)
from gr_fine_model import NO_STAMP  # noqa: E402
from gr_model import (  # noqa: E402
    CHANNELS,
    GAIN_AUTO,
    GAIN_EXTERNAL,
    HIGH_GAIN,
    LOW_GAIN,
    REG,
    run_model,
    write_outputs,
)
from gr_sig_model import PASS_COUNTS, SIG_COUNTERS, SIG_FIELD, TABLE_PASS_BUNCHES  # noqa: E402
from gr_stim import Scenario, column_bunches  # noqa: E402
from gr_tp_model import BUNCH_NS, CORE_NS, TOT_PHASE, edges_clear  # noqa: E402

LATENCY = 128
RESOLUTION = 10
HIT_FRACTION = 0.1
ACCEPT_PER_BUNCH = 100e3 / 40e6

# Trigger-primitive link latency in bunches
TP_LATENCY = 40

# Leading edges in ns after the bunch edge, clear of the tagging window
TOT_OFFSETS = (2.0, 16.0)

# A pulse falls at least this long before the bunch that precedes the channel's next hit
FALL_MARGIN_NS = 1.0

# Columns whose conversion the quiet time before the counter reads allows for
QUIET_COLUMNS = 40

# Pass counts read in pairs, this many bunches apart, at each of these fractions of the traffic
PASS_READ_FRACTIONS = (0.2, 0.4, 0.6, 0.8)
PASS_READ_DISTANCE = 6000

TIME_SOURCES = ("wilkinson", "interp")
GAIN_MODES = {"external": GAIN_EXTERNAL, "auto": GAIN_AUTO}

# Switch level of the AUTO run, well inside the high gain's range
SWITCH = 0xB40

# Share of the AUTO run's hits whose high-gain sample overflows
HIGH_OVERFLOW = 0.25


def enable_link(scenario):
    """Write TP_CTRL and take it at a RESYNC before the traffic starts."""
    stop = scenario.writer.write(scenario.cursor, "TP_CTRL", 1 | TP_LATENCY << 8)
    resync = stop + 200
    scenario.writer.command(resync, "RESYNC")
    return resync + 100


def write_references(scenario, start):
    """Both signatures read after two passes of each walker, then each reference and CRC_CTRL on their own.

    Returns the references and the first bunch after CRC_CTRL.
    """
    scenario.cursor = start + 2 * TABLE_PASS_BUNCHES[1]
    read_register_signature(scenario)
    scenario.cursor = scenario.writer.read(scenario.cursor, "TAB_CRC") + 100
    references = {"REG_CRC": register_signature(scenario.writer), "TAB_CRC": table_signature()}
    enable_checks(scenario, references["REG_CRC"], references["TAB_CRC"])
    return references, scenario.cursor


def read_pass_counts(scenario, start, bunches):
    """Both pass counts in pairs of reads spread over the traffic."""
    for fraction in PASS_READ_FRACTIONS:
        first = max(scenario.cursor, start + int(fraction * bunches))
        read_passes(scenario, first)
        read_passes(scenario, first + PASS_READ_DISTANCE)


def random_high(rng):
    draw = rng.random()
    if draw < 0.7:
        return rng.randint(1, 30)
    if draw < 0.9:
        return rng.randint(31, 200)
    return rng.randint(201, 400)


def fall_ns(bunch, offset, high):
    return bunch * BUNCH_NS + offset + (TOT_PHASE + high + 1) * CORE_NS


def pulse_shape(rng, bunch, next_hit, interpolator=None):
    """Offset and core cycles high of one hit, falling before the bunch ahead of the channel's next hit.

    With the interpolator the offset also keeps off a rising core edge, so that the pulse starts at the core
    edge the model takes.
    """
    limit = (next_hit - 1) * BUNCH_NS - FALL_MARGIN_NS
    high = random_high(rng)
    span = TOT_OFFSETS[1] - TOT_OFFSETS[0]
    while True:
        offset = round(rng.uniform(*TOT_OFFSETS), 1)
        for shift in range(int((TOT_OFFSETS[1] - TOT_OFFSETS[0]) * 2) + 1):
            candidate = round(TOT_OFFSETS[0] + (offset - TOT_OFFSETS[0] + 0.5 * shift) % span, 1)
            if interpolator and not tot_edge_clear(interpolator, bunch, round(candidate * 1000)):
                continue
            if fall_ns(bunch, candidate, high) < limit and edges_clear(bunch, candidate, high):
                return candidate, high
        high = max(1, high // 2)


def generate(bunches, seed, command, time_source="wilkinson", gain="external", checks=False):
    title = f"loss target, {bunches} bunches" + (", interpolator time" if time_source == "interp" else "")
    if gain != "external":
        title += f", gain mode {gain.upper()}"
    if checks:
        title += ", both signature compares enabled"
    scenario = Scenario(title, command, seed, resolution=RESOLUTION)
    rng = scenario.rng
    writer = scenario.writer
    settings = [("LATENCY", LATENCY), ("RESOLUTION", RESOLUTION)]

    # Clock phases of the interpolator and TIME_SRC set from the start
    interpolator = None
    if time_source == "interp":
        interpolator = Interpolator(scenario)
        settings.append(("FINE_CTRL", 1))

    # Both samples of every cell, and the mode set from the start
    front_end = None
    memory = None
    if gain != "external":
        front_end = FrontEnd(scenario)
        memory = front_end.default
        settings.append(("GAIN_CTRL", gain_ctrl(GAIN_MODES[gain], SWITCH)))
    scenario.cursor = scenario.prologue(settings, mode="lossy", memory=memory)
    start = enable_link(scenario)
    references = None
    if checks:
        references, start = write_references(scenario, start)

    # Hits in one bunch of ten, never on a channel of the previous bunch, with stored values. With the
    # interpolator a channel also stays quiet for SPACING bunches, so its register is read before its next edge.
    hits = []
    previous = set()
    quiet_until = {}
    for bunch in range(start, start + bunches - LATENCY):
        if rng.random() >= HIT_FRACTION:
            previous = set()
            continue
        count = 1 if rng.random() < 0.7 else 2
        busy = previous if interpolator is None else {channel for channel, until in quiet_until.items() if until > bunch}
        channels = rng.sample([channel for channel in range(64) if channel not in busy], count)
        for channel in channels:
            if front_end:
                front_end.store(bunch, channel, front_end.random_charge(channel, overflow=HIGH_OVERFLOW))
            else:
                writer.amem(bunch, channel, rng.randint(600, 3300), rng.randint(100, 3000))
            quiet_until[channel] = bunch + SPACING
        hits.append((bunch, channels))
        previous = set(channels)

    # Poisson accepts, each moved to the next hit bunch's accept time
    accepts = 0
    arrival = start + LATENCY
    index = 0
    while True:
        arrival += rng.expovariate(ACCEPT_PER_BUNCH)
        while index < len(hits) and hits[index][0] + LATENCY < arrival:
            index += 1
        if index >= len(hits):
            break
        scenario.accept(hits[index][0] + LATENCY)
        accepts += 1
        index += 1

    # A pulse of random TOT for every hit, from a generator of its own so the hits and accepts stay as drawn
    shapes = random.Random(f"{seed} tot")
    next_hit = {}
    pulses = []
    for bunch, channels in reversed(hits):
        for channel in channels:
            offset, high = pulse_shape(shapes, bunch, next_hit.get(channel, math.inf), interpolator)
            pulses.append((bunch, channel, offset, high))
            next_hit[channel] = bunch
    for bunch, channel, offset, high in reversed(pulses):
        flips = interpolator.bubbles() if interpolator else 0
        writer.tot(bunch, channel, offset, high, flips=flips)
    scenario.last_activity = start + bunches
    scenario.columns = min(scenario.columns, QUIET_COLUMNS)

    # Pass counts during the traffic and the feature's registers once the uplink is quiet
    after = None
    if checks:
        read_pass_counts(scenario, start, bunches)
        read_feature(scenario, scenario.last_activity + 2000 + scenario.columns * column_bunches(RESOLUTION))
        after = scenario.cursor

    # The interpolator counters are read as well, after the same quiet time
    quiet = None
    if interpolator:
        quiet = scenario.last_activity + 2000 + scenario.columns * column_bunches(RESOLUTION)
    scenario.epilogue(after=after, quiet=quiet, gain=front_end is not None)
    return scenario, accepts, len(hits), len(pulses), references


def stamps_certain(ideal):
    """Every hit channel word of every event carries one stamp that the model knows for certain."""
    sources = sum((event.words[0] >> 27) & 1 for event in ideal.events)
    words = [options for event in ideal.events for _bunch, _channel, hit, options, word in event.fine_items
             if hit and word is not None]
    stamped = sum(1 for options in words if options[0] != NO_STAMP)
    certain = sum(1 for options in words if len(options) == 1 and options[0] != NO_STAMP)
    _alternatives, _headers, counters, bounds = ideal.fine_outputs
    print(f"gen_loss: model {sources} of {len(ideal.events)} frames with the interpolator, {len(words)} hit channel "
          f"words, {stamped} with a stamp, {certain} of them certain")
    for name, (low, high) in bounds.items():
        print(f"gen_loss: model {name} {low} to {high}")
    failures = []
    if sources != len(ideal.events):
        failures.append(f"{len(ideal.events) - sources} frames with the Wilkinson time")
    if not words or certain != len(words):
        failures.append(f"{len(words) - certain} hit channel words without a certain stamp")
    if not counters:
        failures.append("the interpolator counters are never read")
    for failure in failures:
        print(f"FAIL: gen_loss: {failure}")
    return not failures


def gain_low_bounds(ideal, limit):
    """Bounds of CNT_GAIN_LOW at its read after the traffic, added to the counters that the testbench checks.

    The model converts every accept, while the chip converts nothing of an overflow record and not the missing
    columns of a data_lost frame, so the count may fall short of the model by every channel of the columns of
    the accepts allowed to lose data.
    """
    address = REG["CNT_GAIN_LOW"][0]
    reads = [start for start, read_address, nbytes, _value, _mask in ideal.read_results
             if read_address <= address and address + 2 <= read_address + nbytes]
    high = ideal.counters["CNT_GAIN_LOW"]
    columns = sorted((len(event.columns) for event in ideal.events), reverse=True)
    low = max(0, high - CHANNELS * sum(columns[:limit]))
    _alternatives, _headers, counters, _bounds = ideal.fine_outputs
    for start in reads:
        counters.append((start, address, low, high))
    return reads, low, high


def auto_picks(ideal, limit):
    """Every column converted in AUTO, both gains picked, and CNT_GAIN_LOW read once after the traffic."""
    modes = {mode for event in ideal.events for mode in column_modes(event)}
    gains = collections.Counter(word[3] for event in ideal.events for word in channel_words(event))
    reads, low, high = gain_low_bounds(ideal, limit)
    print(f"gen_loss: model {high} channels picked low (CNT_GAIN_LOW), {gains[LOW_GAIN]} low-gain and "
          f"{gains[HIGH_GAIN]} high-gain channel words, the read allows {low} to {high}")
    failures = []
    if modes != {GAIN_AUTO}:
        failures.append(f"column modes {sorted(modes)}, expected AUTO only")
    if not gains[LOW_GAIN] or not gains[HIGH_GAIN]:
        failures.append(f"channel words of gains {sorted(gains)} only")
    if len(reads) != 1:
        failures.append(f"CNT_GAIN_LOW read {len(reads)} times, expected once")
    for failure in failures:
        print(f"FAIL: gen_loss: {failure}")
    return not failures


def checks_clean(ideal, references):
    """No fault or count at the last read of the feature, both signatures there equal to their references, and
    every pass-count read checked against the model, each pair of a count advancing."""
    failures = []
    final = ideal.sig_final
    for name in SIG_COUNTERS + ["CRC_STATUS"]:
        if final.get(name) != 0:
            failures.append(f"{name} ends at {final.get(name)} in the model, expected 0")
    feature_reads = [start for start, address, count, *_rest in ideal.read_results if address == 0x7C and count == 32]
    if len(feature_reads) != 1:
        failures.append(f"the feature's registers read {len(feature_reads)} times at the end, expected once")
    else:
        for name in SIG_COUNTERS + ["CRC_STATUS", "REG_CRC", "TAB_CRC"]:
            value, mask = feature_field(ideal, feature_reads[0], name)
            expected = references.get(name, 0)
            print(f"gen_loss: model {name} {value:#x} at the last read (mask {mask:#x}), expected {expected:#x}")
            if value != expected or mask != (1 << 8 * SIG_FIELD[name][1]) - 1:
                failures.append(f"{name} at the last read is {value:#x} (mask {mask:#x}), expected {expected:#x}")
    pass_reads = [(start, address + index) for start, address, count, *_rest in ideal.read_results
                  for index in range(count) if 0x90 <= address + index <= 0x91]
    ranged = {(start, address) for start, address, _nbytes, _low, _span in ideal.sig_ranges}
    advanced = {(second, address) for _first, address, second, _low, _span in ideal.sig_advances}
    unchecked = [read for read in pass_reads if read not in ranged and read not in advanced]
    print(f"gen_loss: model {len(pass_reads)} pass-count reads, {len(ranged)} within a range, "
          f"{len(ideal.sig_advances)} advances")
    for first, address, second, low, span in ideal.sig_advances:
        name = PASS_COUNTS[address - 0x90]
        print(f"gen_loss: model {name} advances by {low} to {low + span} from bunch {first} to bunch {second}")
        if low < 1:
            failures.append(f"{name} need not advance from bunch {first} to bunch {second}")
    if unchecked:
        failures.append(f"pass-count reads {unchecked} checked neither within a range nor by their advance")
    if len(ideal.sig_advances) < 2 * len(PASS_READ_FRACTIONS):
        failures.append(f"{len(ideal.sig_advances)} advances of the pass counts checked, expected at least "
                        f"{2 * len(PASS_READ_FRACTIONS)}")
    for failure in failures:
        print(f"FAIL: gen_loss: {failure}")
    return not failures


def main():
    parser = argparse.ArgumentParser(description="Generate the loss-rate stimulus")
    parser.add_argument("--bunches", type=int, default=2_000_000, help="bunches of traffic")
    parser.add_argument("--seed", type=int, default=20)
    parser.add_argument("--out", required=True, help="stimulus file")
    parser.add_argument("--model-out", help="also run the model into this folder")
    parser.add_argument("--max-lost-fraction", type=float, default=0.001, help="loss limit written to check.txt")
    parser.add_argument("--time-src", choices=TIME_SOURCES, default="wilkinson", help="time source of every event")
    parser.add_argument("--gain", choices=GAIN_MODES, default="external", help="gain mode of every event")
    parser.add_argument("--checks", action="store_true", help="enable both signature compares after the settings")
    args = parser.parse_args()

    command = f"dv/model/gen_loss.py --bunches {args.bunches} --seed {args.seed}"
    if args.time_src != "wilkinson":
        command += f" --time-src {args.time_src}"
    if args.gain != "external":
        command += f" --gain {args.gain}"
    if args.checks:
        command += " --checks"
    print(f"gen_loss: {args.bunches} bunches, seed {args.seed}, time source {args.time_src}, gain mode {args.gain}"
          + (", both signature compares" if args.checks else ""))
    began = time.time()
    scenario, accepts, hits, pulses, references = generate(args.bunches, args.seed, command, args.time_src, args.gain,
                                                           args.checks)
    size = scenario.writer.save(args.out)
    print(f"gen_loss: {hits} hit bunches, {pulses} pulses, {accepts} accepts, {size} bytes in {args.out} "
          f"({time.time() - began:.1f} s)")
    if not args.model_out:
        return 0

    ideal, estimate, comparison = run_model(args.out)
    limit = int(args.max_lost_fraction * len(ideal.events))
    picks_ok = args.gain == "external" or auto_picks(ideal, limit)
    write_outputs(args.model_out, args.out, ideal, estimate, comparison, True, {"max_lost": limit})
    lost = len(ideal.events) - comparison["same"]
    totals = ideal.tp.totals
    print(
        f"gen_loss: model {len(ideal.events)} frames, estimate loses {lost} "
        f"(overflow {comparison['overflow']}, data_lost {comparison['data_lost']}), limit {limit} "
        f"({time.time() - began:.1f} s)"
    )
    print(f"gen_loss: model {totals['words']} link words, closures lost {totals['lost_low']} to {totals['lost_high']}")
    failed = False
    if accepts != len(ideal.events):
        print(f"FAIL: gen_loss: {accepts} accepts but {len(ideal.events)} frames in the model")
        failed = True
    if totals["lost_high"] or any("tot pulse edge" in warning for warning in ideal.stim.warnings):
        print("FAIL: gen_loss: the stimulus may lose a closure or places a pulse edge near a bunch edge")
        failed = True
    if args.time_src == "interp" and not stamps_certain(ideal):
        failed = True
    if not picks_ok:
        failed = True
    if args.checks and not checks_clean(ideal, references):
        failed = True
    if failed:
        return 1
    print(f"PASS: gen_loss ({args.out})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
