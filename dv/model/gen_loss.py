#!/usr/bin/env python3
# Loss-rate stimulus

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gr_model import run_model, write_outputs  # noqa: E402
from gr_stim import Scenario  # noqa: E402

LATENCY = 128
RESOLUTION = 10
HIT_FRACTION = 0.1
ACCEPT_PER_BUNCH = 100e3 / 40e6


def generate(bunches, seed, command):
    scenario = Scenario(f"loss target, {bunches} bunches", command, seed, resolution=RESOLUTION)
    rng = scenario.rng
    start = scenario.prologue([("LATENCY", LATENCY), ("RESOLUTION", RESOLUTION)], mode="lossy")

    # Hits in one bunch of ten, never on a channel of the previous bunch
    hits = []
    previous = set()
    for bunch in range(start, start + bunches - LATENCY):
        if rng.random() >= HIT_FRACTION:
            previous = set()
            continue
        count = 1 if rng.random() < 0.7 else 2
        channels = rng.sample([channel for channel in range(64) if channel not in previous], count)
        scenario.hit(bunch, channels)
        hits.append(bunch)
        previous = set(channels)

    # Poisson accepts, each moved to the next hit bunch's accept time
    accepts = 0
    arrival = start + LATENCY
    index = 0
    while True:
        arrival += rng.expovariate(ACCEPT_PER_BUNCH)
        while index < len(hits) and hits[index] + LATENCY < arrival:
            index += 1
        if index >= len(hits):
            break
        scenario.accept(hits[index] + LATENCY)
        accepts += 1
        index += 1
    scenario.last_activity = start + bunches
    scenario.columns = min(scenario.columns, 40)
    scenario.epilogue()
    return scenario, accepts, len(hits)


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
    scenario, accepts, hits = generate(args.bunches, args.seed, command)
    size = scenario.writer.save(args.out)
    print(f"gen_loss: {hits} hit bunches, {accepts} accepts, {size} bytes in {args.out} ({time.time() - began:.1f} s)")
    if not args.model_out:
        return 0

    ideal, estimate, comparison = run_model(args.out)
    limit = int(args.max_lost_fraction * len(ideal.events))
    write_outputs(args.model_out, args.out, ideal, estimate, comparison, True, {"max_lost": limit})
    lost = len(ideal.events) - comparison["same"]
    print(
        f"gen_loss: model {len(ideal.events)} frames, estimate loses {lost} "
        f"(overflow {comparison['overflow']}, data_lost {comparison['data_lost']}), limit {limit} "
        f"({time.time() - began:.1f} s)"
    )
    if accepts != len(ideal.events):
        print(f"FAIL: gen_loss: {accepts} accepts but {len(ideal.events)} frames in the model")
        return 1
    print(f"PASS: gen_loss ({args.out})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
