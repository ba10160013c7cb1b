#!/usr/bin/env python3
"""Column conversion time at the top, per resolution, time source and gain mode."""

import argparse
import re
import sys
from pathlib import Path

START = re.compile(r"^conv_time: start at core cycle (\d+), bunch (-?\d+), column \d+, range (\d+), rd_time [01]$",
                   re.MULTILINE)

# Default ramp counts and the 64 channels of the continuous build
RAMP_RESET = 40
RAMP_SETTLE = 40
CHANNELS = 64


# The first column of an event waits one cycle at the top for its EVENT entry
EVENT_ENTRY = 1

# Blocks in the order of the table; AUTO converts with the Wilkinson time and has its bounds
SOURCES = ("wilkinson", "interp", "auto")


def unit_bound(resolution, source):
    """Largest cycles per column at the port of gr_wilk."""
    if source != "interp":
        return 2 * (RAMP_RESET + RAMP_SETTLE + (1 << resolution) + 2) + CHANNELS + 3
    return RAMP_RESET + RAMP_SETTLE + (1 << resolution) + 2 + 2 * CHANNELS + 3


def top_bound(resolution, source):
    """Largest column period at the top for single-column events."""
    return unit_bound(resolution, source) + EVENT_ENTRY


def read_plan(path):
    plan = []
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        resolution, source, first, columns = line.split()
        plan.append((int(resolution), source, int(first), int(columns)))
    return plan


def main():
    parser = argparse.ArgumentParser(description="Column periods of the conversion time run")
    parser.add_argument("log", type=Path)
    parser.add_argument("plan", type=Path)
    args = parser.parse_args()

    failures = []
    for path in (args.log, args.plan):
        if not path.exists():
            print(f"FAIL: conv-time: {path} not found")
            return 1
    text = args.log.read_text(errors="replace")
    if not re.search(r"^PASS: cont_top conv_time$", text, re.MULTILINE) or re.search(r"^FAIL", text, re.MULTILINE):
        failures.append("the testbench run did not pass")
    starts = [(int(cycle), int(bunch), int(code) + 8) for cycle, bunch, code in START.findall(text)]
    plan = read_plan(args.plan)
    if not plan:
        failures.append("the plan lists no block")

    # Each block's column starts lie between its first accept and the next block's
    figures = {}
    for index, (resolution, source, first, columns) in enumerate(plan):
        end = plan[index + 1][2] if index + 1 < len(plan) else None
        block = [(cycle, code) for cycle, bunch, code in starts if bunch >= first and (end is None or bunch < end)]
        if len(block) != columns or any(code != resolution for _cycle, code in block):
            failures.append(f"{source} at {resolution} bits: {len(block)} column starts at ranges "
                            f"{sorted({code for _cycle, code in block})}, expected {columns} at {resolution} bits")
            continue
        periods = [later - earlier for (earlier, _a), (later, _b) in zip(block, block[1:])]
        print(f"conv-time: {source} at {resolution} bits, periods {periods} core cycles")

        # The period between the third and fourth columns, once the queue is full, must repeat
        if len(periods) < 3 or periods[2] != periods[1]:
            failures.append(f"{source} at {resolution} bits: period not steady ({periods})")
            continue
        figures[(resolution, source)] = periods[2]

    resolutions = sorted({resolution for resolution, *_rest in plan})
    print("conv-time: core cycles per column, back to back, 64 channels, no comparator firing, ramp counts 40 and 40")
    print("   R   Wilkinson     top   gr_wilk   interpolator     top   gr_wilk        AUTO     top   gr_wilk")
    for resolution in resolutions:
        cells = []
        for source in SOURCES:
            width = {"wilkinson": 9, "interp": 12, "auto": 10}[source]
            value = figures.get((resolution, source))
            top = top_bound(resolution, source)
            unit = unit_bound(resolution, source)
            if value is None:
                failures.append(f"no {source} figure at {resolution} bits")
                cells.append(f"{'missing':>{width}}   {top:5d}   {unit:7d}")
                continue
            cells.append(f"{value:{width}d}   {top:5d}   {unit:7d}")
            if value > top:
                failures.append(f"{source} at {resolution} bits takes {value} cycles at the top, the specification "
                                f"allows {top} ({unit} at gr_wilk and {EVENT_ENTRY} for the EVENT entry)")
        print(f"  {resolution:2d}   {'   '.join(cells)}")

    for failure in failures:
        print(f"FAIL: conv-time: {failure}")
    if failures:
        return 1
    print("PASS: conv-time")
    return 0


if __name__ == "__main__":
    sys.exit(main())
