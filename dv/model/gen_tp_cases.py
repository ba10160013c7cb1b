#!/usr/bin/env python3
# Trigger-primitive stimulus cases

import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from case_command import model_case, parse_case_args, run_cases  # noqa: E402
from gen_cases import check  # noqa: E402
from gr_model import CHANNELS, HANDSHAKE_BUNCHES, REG  # noqa: E402
from gr_stim import I2C_BUS_FREE_BUNCHES, STOP_DETECT_BUNCHES, i2c_write_stop  # noqa: E402
from gr_tp_model import BUNCH_NS, CORE_NS, TARGET_TP, THRESHOLD_BASE, edges_clear  # noqa: E402

CASES = {}

# Leading edges of ordinary pulses, in ns after the bunch edge, clear of the tagging window on both sides
OFFSET_RANGE = (2.0, 16.0)

# Offsets whose leading edge lands in the last core period of its bunch or just after its end
WINDOW_BEFORE_OFFSETS = (21.2, 22.6)

# Offsets whose leading edge lands in the first core period of its bunch
WINDOW_AFTER_OFFSETS = (0.0, 0.4)


def case(seed):
    def register(function):
        CASES[function.__name__.removeprefix("case_")] = (function, seed)
        return function

    return register


def channel_data(offset=0, cell=None, enable=1, channel=0):
    cell = channel // 16 if cell is None else cell
    return offset | cell << 8 | enable << 10


class Pulses:
    """Discriminator pulses with whole core cycles, one channel at a time."""

    def __init__(self, scenario):
        self.scenario = scenario
        self.writer = scenario.writer
        self.rng = scenario.rng
        self.free_from = {}
        self.rises = {}
        self.count = 0

    def free(self, channel, bunch):
        return bunch >= self.free_from.get(channel, 0)

    def add(self, bunch, channel, offset, high, low=1, count=1, exact=True):
        """Add a pulse train; with exact set, move its offset up until no edge comes near a bunch edge."""
        if not self.free(channel, bunch):
            raise ValueError(f"channel {channel} is still high at bunch {bunch}")
        if exact and not edges_clear(bunch, offset, high, low, count):
            steps = int((OFFSET_RANGE[1] - OFFSET_RANGE[0]) * 2) + 1
            candidates = [OFFSET_RANGE[0] + 0.5 * ((step + int(2 * offset)) % steps) for step in range(steps)]
            clear = [value for value in candidates if edges_clear(bunch, value, high, low, count)]
            if not clear:
                raise ValueError(f"no offset keeps the edges of a {high}-cycle pulse clear of the bunch edges")
            offset = clear[0]
        end = bunch * BUNCH_NS + offset + (1.5 + count * (high + low)) * CORE_NS
        self.free_from[channel] = int(math.ceil(end / BUNCH_NS)) + 1
        self.writer.tot(bunch, channel, offset, high, low, count)
        self.rises.setdefault(bunch, []).append(channel)
        self.count += count
        self.scenario.last_activity = max(self.scenario.last_activity, self.free_from[channel])

    def random_high(self):
        draw = self.rng.random()
        if draw < 0.7:
            return self.rng.randint(1, 30)
        if draw < 0.9:
            return self.rng.randint(31, 200)
        return self.rng.randint(201, 400)

    def traffic(self, start, stop, rate, channels=range(CHANNELS), quiet=()):
        """Random pulses on every channel, each with a random offset and length."""
        for bunch in range(start, stop):
            if any(low <= bunch < high for low, high in quiet):
                continue
            for channel in channels:
                if self.rng.random() < rate and self.free(channel, bunch):
                    self.add(bunch, channel, round(self.rng.uniform(*OFFSET_RANGE), 1), self.random_high())


def link(scenario, enable, latency, settle=200):
    """Write TP_CTRL and let a RESYNC take it; returns the RESYNC bunch."""
    stop = scenario.writer.write(scenario.cursor, "TP_CTRL", int(enable) | latency << 8)
    resync = stop + settle
    scenario.writer.command(resync, "RESYNC")
    scenario.cursor = resync + 100
    return resync


def settings(scenario, entries):
    """Indirect writes of target 3, one transaction each."""
    for index, data in entries:
        scenario.indirect_write_at(TARGET_TP, index, data)


def accepts(scenario, pulses, start, stop, latency, spacing):
    """Accept a bunch with a leading edge about every 'spacing' bunches, with stored values of its channels."""
    count = 0
    bunch = start
    while bunch < stop:
        while bunch < stop and bunch not in pulses.rises:
            bunch += 1
        if bunch >= stop:
            break
        for channel in pulses.rises[bunch]:
            scenario.writer.amem(bunch, channel, scenario.rng.randint(600, 3300), scenario.rng.randint(100, 3000))
        scenario.accept(bunch + latency)
        count += 1
        bunch += spacing
    return count


def begin_case(scenario, registers=()):
    """Prologue at 8 bits and latency 10 with more registers if given; returns the pulse writer."""
    scenario.resolution = 8
    scenario.cursor = scenario.prologue([("LATENCY", 10), ("RESOLUTION", 8), *registers])
    return Pulses(scenario)


# Cases


def random_traffic(scenario):
    latency = 20
    scenario.resolution = 8
    pulses = Pulses(scenario)

    # Settings from the first bunch after i_rst_n, with a pulse in that bunch
    pulses.add(2, 7, 3.0, 12)
    scenario.cursor = 2
    settings(scenario, [
        (3, channel_data(offset=10, channel=3)),
        (9, channel_data(enable=0, channel=9)),
        (40, channel_data(offset=200, channel=40)),
        (5, channel_data(cell=3)),
        (THRESHOLD_BASE + 2, 20),
    ])
    scenario.indirect_read(TARGET_TP, 5)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", 8)])
    scenario.cursor = start
    resync = link(scenario, True, 45)

    # Traffic with accepts, then the link disabled again
    begin = resync + 10
    pulses.traffic(begin, begin + 4000, 0.02)
    events = accepts(scenario, pulses, begin + 50, begin + 3900, latency, 300)
    scenario.cursor = max(scenario.cursor, begin + 4200)
    scenario.epilogue()
    return {"frames": events, "tp_words": 3900, "traffic": (begin, begin + 4000)}


@case(seed=41)
def case_tp_random(scenario):
    return random_traffic(scenario)


@case(seed=42)
def case_tp_energy(scenario):
    pulses = begin_case(scenario)
    settings(scenario, [
        (1, channel_data(offset=10, channel=1)),
        (2, channel_data(offset=255, channel=2)),
        (3, channel_data(offset=100, channel=3)),
        (THRESHOLD_BASE + 3, 50),
    ])
    resync = link(scenario, True, 50)
    bunch = resync + 20

    # Saturated TOTs: exactly 255, just above, and far above with the channel waiting for the fall
    for channel, high in ((0, 255), (0, 256), (4, 300), (5, 700)):
        pulses.add(bunch, channel, 2.0, high)
        bunch += 100

    # Offsets above, at and below the TOT
    for channel, high in ((1, 5), (1, 10), (1, 11), (2, 300), (3, 99), (3, 150)):
        pulses.add(bunch, channel, 2.0, high)
        bunch += 40

    # Compression points within one cell of the default map
    for total in (7, 8, 15, 16, 17, 31, 32, 1023, 1024, 4080):
        left = total
        channel = 16
        while left:
            high = min(255, left)
            pulses.add(bunch, channel, 2.0 + (channel % 4), high)
            left -= high
            channel += 1
        bunch += 40

    # Cell 3 threshold: 49 is dropped, 50 is kept
    for total in (49, 50):
        pulses.add(bunch, 48, 2.0, total)
        bunch += 40

    # Leading edges in the last core period of a bunch or just after it, each alone in its two bunches
    for index, (channel, high) in enumerate(((20, 7), (33, 12), (10, 3), (21, 5), (34, 9), (11, 4), (52, 60),
                                             (22, 6))):
        pulses.add(bunch, channel, WINDOW_BEFORE_OFFSETS[index % 2], high, exact=False)
        bunch += 40

    # Leading edges in the first core period of a bunch, each alone in its bunch and the one before
    for index, (channel, high) in enumerate(((23, 7), (35, 12), (12, 3), (24, 5), (36, 10), (13, 4), (53, 60),
                                             (25, 6))):
        pulses.add(bunch, channel, WINDOW_AFTER_OFFSETS[index % 2], high, exact=False)
        bunch += 40
    scenario.cursor = bunch + 200
    scenario.epilogue()
    return {"frames": 0, "tp_words": 1000, "edge_warnings": 8, "window_edges": (8, 8)}


@case(seed=43)
def case_tp_loss(scenario):
    pulses = begin_case(scenario)
    resync = link(scenario, True, 40)
    bunch = resync + 20

    # One channel alone in its cell, four closures two core cycles apart. The offset keeps the first
    # leading edge out of the tagging window and the last fall more than 1 ns before the bunch edge.
    pulses.add(bunch, 5, 1.7, 1, 1, 4)
    bunch += 40

    # Every channel once in one bunch, and every channel twice
    for channel in range(CHANNELS):
        pulses.add(bunch, channel, 2.0, 1 + channel % 16)
    bunch += 40
    for channel in range(CHANNELS):
        pulses.add(bunch, channel, 2.0, 1 + channel % 5, 1, 2)
    bunch += 40

    # Every channel of cell 0 three times within five core cycles: the cell cannot serve them all
    for channel in range(16):
        pulses.add(bunch, channel, 2.0, 1, 1, 3)
    for channel in range(16, 20):
        pulses.add(bunch, channel, 3.0, 9)
    bunch += 40

    # The lone channel again, back to back
    pulses.add(bunch, 5, 1.7, 1, 1, 4)
    scenario.cursor = bunch + 200
    scenario.epilogue()
    return {"frames": 0, "tp_words": 200, "lost": (11, 16)}


@case(seed=44)
def case_tp_one_cell(scenario):
    pulses = begin_case(scenario)
    writer = scenario.writer

    # Map every channel to cell 0: one full write, then only the index and the command for the others
    settings(scenario, [(16, channel_data(cell=0))])
    for channel in range(17, CHANNELS):
        stop = writer.write(scenario.cursor, REG["IND_ADDR"][0], channel, nbytes=1)
        scenario.cursor = writer.write(stop, "IND_CMD", 2)
    scenario.indirect_read(TARGET_TP, 63)
    resync = link(scenario, True, 44)
    bunch = resync + 20

    # A burst of every channel drains through one cell
    for channel in range(CHANNELS):
        pulses.add(bunch, channel, 2.0, 1 + channel % 7)
    bunch += 40

    # Sums of 8,191 and 8,192
    for extra in (31, 32):
        for channel in range(32):
            pulses.add(bunch, channel, 2.0, 255)
        pulses.add(bunch, 40, 3.0, extra)
        bunch += 40

    # Two closures on every channel add up beyond 16,383
    for channel in range(CHANNELS):
        pulses.add(bunch, channel, 2.0, 2)
        pulses.free_from[channel] = bunch
        pulses.add(bunch, channel, 12.0, 255)
    bunch += 40
    scenario.cursor = bunch + 200
    scenario.epilogue()
    return {"frames": 0, "tp_words": 150}


@case(seed=45)
def case_tp_latency(scenario):
    latency = 12
    scenario.resolution = 8
    pulses = Pulses(scenario)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", 8)])
    writer = scenario.writer
    scenario.cursor = start

    # Smallest latency from a value below it, then the largest, a shorter one, off, and on with a new one
    resyncs = []
    for enable, value in ((True, 0), (True, 63), (True, 50), (False, 50), (True, 38)):
        resyncs.append(link(scenario, enable, value))
        scenario.cursor = resyncs[-1] + 4500
    end = scenario.cursor

    # Sparse traffic throughout, with a BC0 and a RESYNC inside the latency away from the I2C writes
    pulses.traffic(resyncs[0] - 100, end, 0.003)
    for resync in resyncs:
        writer.command(resync + 1000, "BC0")
        writer.command(resync + 1030, "RESYNC")
        writer.command(resync + 2500, "BC0")
    accepts(scenario, pulses, resyncs[0] + 50, end - 300, latency, 900)
    scenario.cursor = end + 200
    scenario.epilogue()
    return {"tp_words": 15000, "repeat_errors": 25}


@case(seed=46)
def case_tp_mask(scenario):
    window = 2000
    pulses = begin_case(scenario, [("TRIG_CTRL", 4), ("RATE_WINDOW", window), ("RATE_LIMIT", 16)])
    run_start = scenario.cursor - 100
    writer = scenario.writer
    settings(scenario, [(22, channel_data(enable=0, channel=22))])
    resync = link(scenario, True, 40)
    bunch = resync + 30

    # TP_EN clear and set on two channels of one cell
    for _ in range(3):
        pulses.add(bunch, 22, 2.0, 30)
        pulses.add(bunch, 23, 2.0, 5)
        bunch += 40

    # The 17th hit within the rate window masks channel 30 automatically, in traffic. The hits keep
    # clear of the window edges, which the chip places up to 300 bunches before the model does.
    while not 500 <= (bunch - run_start) % window <= 1300:
        bunch += 1
    for index in range(24):
        pulses.add(bunch + 7 * index, 30, 2.0, 20 + index % 4)
    bunch += 200

    # CH_MASK written in traffic and taken at a RESYNC, with closures near the change
    stop = writer.write(bunch, "CH_MASK", (1 << 40) | (1 << 41))
    for index in range(4):
        pulses.add(bunch + 20 * index, 40, 2.0, 6)
        pulses.add(bunch + 20 * index + 7, 42, 2.0, 6)
    change = stop + 100
    writer.command(change, "RESYNC")
    for offset in range(10):
        pulses.add(change + offset, 40 + offset % 2, 2.0, 5)
    bunch = change + 300
    for index in range(4):
        pulses.add(bunch + 20 * index, 40, 2.0, 6)
        pulses.add(bunch + 20 * index + 7, 42, 2.0, 6)
    scenario.cursor = bunch + 400
    scenario.epilogue()
    return {"frames": 0, "tp_words": 2000, "counters": {"CNT_AUTOMASK": 1}}


def soft_reset(scenario, bunch, bits):
    """Write SOFT_RESET in a bunch; returns the first bunch after the handshake."""
    span = i2c_write_stop(1) + STOP_DETECT_BUNCHES
    scenario.writer.write(bunch, "SOFT_RESET", bits, span=span)
    return bunch + span + HANDSHAKE_BUNCHES + 1


def soft_reset_traffic(scenario, bits):
    latency = 10
    pulses = begin_case(scenario)
    resync = link(scenario, True, 42)

    # Accepts before and after, TP traffic throughout and through the handshake
    begin = resync + 10
    quiet = begin + 3000
    first = soft_reset(scenario, quiet, bits)

    # Settings write as soon as the bus is free, with no closure while the core takes it
    bus_free = quiet + i2c_write_stop(1) + I2C_BUS_FREE_BUNCHES + 8
    scenario.cursor = bus_free
    settings(scenario, [(12, channel_data(offset=3, channel=12))])
    taken = bus_free + i2c_write_stop(11)
    end = taken + 1500

    # A pulse in the first bunch after the handshake
    pulses.add(first, 17, 2.0, 20)
    pulses.add(first, 50, 4.0, 3)
    pulses.traffic(begin, first + 1500, 0.02, quiet=[(first - 1, first + 1)])
    pulses.traffic(taken - 400, end, 0.02, quiet=[(taken - 50, taken + 30)])
    events = accepts(scenario, pulses, begin + 50, quiet - 600, latency, 300)
    events += accepts(scenario, pulses, first + 600, first + 1400, latency, 300)
    events += accepts(scenario, pulses, taken + 100, end - 200, latency, 300)
    scenario.cursor = end + 200
    scenario.epilogue()
    return {"frames": events, "tp_words": 6000}


@case(seed=47)
def case_tp_sreset_bunch(scenario):
    return soft_reset_traffic(scenario, 1)


@case(seed=48)
def case_tp_sreset_core(scenario):
    return soft_reset_traffic(scenario, 2)


@case(seed=49)
def case_tp_min_latency(scenario):
    latency = 10
    pulses = begin_case(scenario)

    # Latency 0 is clamped to the smallest legal one
    resync = link(scenario, True, 0)

    # A bunch soft reset and then a core soft reset, each in traffic, with a pulse in the first bunch after it
    begin = resync + 10
    resets = []
    bunch = begin + 2500
    for bits in (1, 2):
        first = soft_reset(scenario, bunch, bits)
        pulses.add(first, 17 + bits, 2.0, 20)
        resets.append((bunch, first))
        bunch = first + 2500
    end = bunch
    pulses.traffic(begin, end, 0.02, quiet=[(first - 1, first + 1) for _bunch, first in resets])
    events = accepts(scenario, pulses, begin + 50, resets[0][0] - 600, latency, 300)
    events += accepts(scenario, pulses, resets[0][1] + 600, resets[1][0] - 600, latency, 300)
    events += accepts(scenario, pulses, resets[1][1] + 600, end - 200, latency, 300)
    scenario.cursor = end + 200
    scenario.epilogue()
    return {"frames": events, "tp_words": 7000}


@case(seed=50)
def case_tp_burst(scenario):
    pulses = begin_case(scenario)
    resync = link(scenario, True, 40)
    bunch = resync + 20

    # One closure from every channel in one bunch, all in the same core cycle: short, mid and saturated TOTs
    for high in (1, 5, 30, 255):
        for channel in range(CHANNELS):
            pulses.add(bunch, channel, 2.0, high, exact=False)
        bunch += 40

    # One closure from every channel in one bunch, the channels of each cell closing a cycle or more apart.
    # TOTs 7, 8, 17 and 18 are left out because their trailing edges come near a bunch edge.
    highs = [high for high in range(1, 21) if high not in (7, 8, 17, 18)]
    for channel in range(CHANNELS):
        pulses.add(bunch, channel, 2.0, highs[channel % 16], exact=False)
    bunch += 40

    # The same burst from every channel at random offsets and TOTs
    for channel in range(CHANNELS):
        pulses.add(bunch, channel, round(scenario.rng.uniform(*OFFSET_RANGE), 1), scenario.rng.randint(1, 60))
    bunch += 40
    scenario.cursor = bunch + 200
    scenario.epilogue()
    return {"frames": 0, "tp_words": 300, "lost": (0, 0)}


# Checks of each case against its intent


def tp_check(name, expect, ideal, estimate, comparison):
    tp = ideal.tp
    allowed = expect.get("edge_warnings", 0)
    warnings = [text for text in ideal.stim.warnings if "tot pulse edge" in text]
    others = [text for text in ideal.stim.warnings if "tot pulse edge" not in text]
    errors = []
    if len(warnings) != allowed:
        errors.append(f"{len(warnings)} pulse edges near a bunch edge, expected {allowed}")
    ideal.stim.warnings = others
    errors += check(name, expect, ideal, estimate, comparison)
    ideal.stim.warnings = warnings + others
    data = sum(1 for _described, words, _group in tp.lines.values() if words[0] != 0x8FFFFFFF)
    if data < expect.get("tp_words", 1):
        errors.append(f"{data} link words describe a bunch, expected at least {expect.get('tp_words', 1)}")
    if "lost" in expect and (tp.totals["lost_low"], tp.totals["lost_high"]) != expect["lost"]:
        errors.append(f"lost closures {tp.totals['lost_low']} to {tp.totals['lost_high']}, expected {expect['lost']}")
    if tp.totals["repeat_errors"] != expect.get("repeat_errors", 0):
        errors.append(f"{tp.totals['repeat_errors']} error words for bunches already described")
    same = sum(1 for group in tp.groups if group.kind == "same")
    before, after = expect.get("window_edges", (0, 0))
    if same != before + after:
        errors.append(f"{same} leading edges in the tagging window described, expected {before + after}")
    if (tp.totals["tag_before_edge"], tp.totals["tag_after_edge"]) != (before, after):
        errors.append(f"{tp.totals['tag_before_edge']} leading edges in the window before a bunch edge and "
                      f"{tp.totals['tag_after_edge']} after one, expected {before} and {after}")
    return errors


def main():
    args = parse_case_args("Generate the trigger-primitive stimulus cases")

    def generate(name, function, seed):
        expect, (ideal, estimate, comparison), size, size_errors = model_case("gen_tp_cases.py", name, function,
                                                                            seed, args)
        errors = tp_check(name, expect, ideal, estimate, comparison) + size_errors
        totals = ideal.tp.totals
        print(
            f"  {'PASS' if not errors else 'FAIL'}  {name:16s} {len(ideal.events):3d} frames  {totals['words']:5d} "
            f"link words  lost {totals['lost_low']}-{totals['lost_high']}  end {ideal.stim.end}  {size} bytes"
        )
        return errors

    return run_cases("gen_tp_cases", CASES, args.case or list(CASES), generate)


if __name__ == "__main__":
    sys.exit(main())
