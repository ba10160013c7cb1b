#!/usr/bin/env python3
# Loss-rate stimulus

import argparse
import math
import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gr_model import run_model, write_outputs  # noqa: E402
from gr_stim import Scenario  # noqa: E402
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


def enable_link(scenario):
    """Write TP_CTRL and take it at a RESYNC before the traffic starts."""
    stop = scenario.writer.write(scenario.cursor, "TP_CTRL", 1 | TP_LATENCY << 8)
    resync = stop + 200
    scenario.writer.command(resync, "RESYNC")
    return resync + 100


def random_high(rng):
    draw = rng.random()
    if draw < 0.7:
        return rng.randint(1, 30)
    if draw < 0.9:
        return rng.randint(31, 200)
    return rng.randint(201, 400)


def fall_ns(bunch, offset, high):
    return bunch * BUNCH_NS + offset + (TOT_PHASE + high + 1) * CORE_NS


def pulse_shape(rng, bunch, next_hit):
    """Offset and core cycles high of one hit, falling before the bunch ahead of the channel's next hit."""
    limit = (next_hit - 1) * BUNCH_NS - FALL_MARGIN_NS
    high = random_high(rng)
    span = TOT_OFFSETS[1] - TOT_OFFSETS[0]
    while True:
        offset = round(rng.uniform(*TOT_OFFSETS), 1)
        for shift in range(int((TOT_OFFSETS[1] - TOT_OFFSETS[0]) * 2) + 1):
            candidate = round(TOT_OFFSETS[0] + (offset - TOT_OFFSETS[0] + 0.5 * shift) % span, 1)
            if fall_ns(bunch, candidate, high) < limit and edges_clear(bunch, candidate, high):
                return candidate, high
        high = max(1, high // 2)


def generate(bunches, seed, command):
    scenario = Scenario(f"loss target, {bunches} bunches", command, seed, resolution=RESOLUTION)
    rng = scenario.rng
    writer = scenario.writer
    scenario.cursor = scenario.prologue([("LATENCY", LATENCY), ("RESOLUTION", RESOLUTION)], mode="lossy")
    start = enable_link(scenario)

    # Hits in one bunch of ten, never on a channel of the previous bunch, with stored values
    hits = []
    previous = set()
    for bunch in range(start, start + bunches - LATENCY):
        if rng.random() >= HIT_FRACTION:
            previous = set()
            continue
        count = 1 if rng.random() < 0.7 else 2
        channels = rng.sample([channel for channel in range(64) if channel not in previous], count)
        for channel in channels:
            writer.amem(bunch, channel, rng.randint(600, 3300), rng.randint(100, 3000))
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
            offset, high = pulse_shape(shapes, bunch, next_hit.get(channel, math.inf))
            pulses.append((bunch, channel, offset, high))
            next_hit[channel] = bunch
    for bunch, channel, offset, high in reversed(pulses):
        writer.tot(bunch, channel, offset, high)
    scenario.last_activity = start + bunches
    scenario.columns = min(scenario.columns, 40)
    scenario.epilogue()
    return scenario, accepts, len(hits), len(pulses)


def main():
    parser = argparse.ArgumentParser(description="Generate the loss-rate stimulus")
    parser.add_argument("--bunches", type=int, default=2_000_000, help="bunches of traffic")
    parser.add_argument("--seed", type=int, default=20)
    parser.add_argument("--out", required=True, help="stimulus file")
    parser.add_argument("--model-out", help="also run the model into this folder")
    parser.add_argument("--max-lost-fraction", type=float, default=0.001, help="loss limit written to check.txt")
    args = parser.parse_args()

    command = f"dv/model/gen_loss.py --bunches {args.bunches} --seed {args.seed}"
    print(f"gen_loss: {args.bunches} bunches, seed {args.seed}")
    began = time.time()
    scenario, accepts, hits, pulses = generate(args.bunches, args.seed, command)
    size = scenario.writer.save(args.out)
    print(f"gen_loss: {hits} hit bunches, {pulses} pulses, {accepts} accepts, {size} bytes in {args.out} "
          f"({time.time() - began:.1f} s)")
    if not args.model_out:
        return 0

    ideal, estimate, comparison = run_model(args.out)
    limit = int(args.max_lost_fraction * len(ideal.events))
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
    if failed:
        return 1
    print(f"PASS: gen_loss ({args.out})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
