#!/usr/bin/env python3
# Interpolator stimulus cases

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from case_command import model_case, parse_case_args, run_cases  # noqa: E402
from gen_cases import check  # noqa: E402
from gen_tp_cases import Pulses  # noqa: E402
from gr_fine_model import BUNCH_PS, CORE_PS, GUARD, NO_STAMP, TAPS, signed_stamp  # noqa: E402
from gr_model import CHANNELS, HANDSHAKE_BUNCHES  # noqa: E402
from gr_stim import I2C_BUS_FREE_BUNCHES, STOP_DETECT_BUNCHES, i2c_write_stop  # noqa: E402
from gr_tp_model import edges_clear  # noqa: E402

CASES = {}

UNIT_PS = CORE_PS / TAPS

# Bunches between two hits of one channel, beyond the longest read age of 480 core cycles
SPACING = 55

# Taps flipped next to each transition, relative to the phase: p - 1 and p + 2 move the decoded phase
# by one unit, p - 2, p + 3, p - 17 and p - 14 leave it
FALL_BUBBLES = (1 << 31, 1 << 2, 1 << 30, 1 << 3)
RISE_BUBBLES = (1 << 15, 1 << 18)

# Two more ones in the zero half give a second transition, a pattern the block must discard
BAD_PATTERN = 0x60

# Bunches a column of 64 channels at 8 bits takes to convert and send, at most
COLUMN_BUNCHES = 80

# Bunches between two accepts of one column each, so that the uplink keeps up
ACCEPT_SPACING = 90

# Pulse edges stay this far from a bunch edge, where the discriminator flops would take either bunch
FLOP_MARGIN_PS = 60

# Bunches from a burst's first edge to its last write at the bound of 320 core cycles
BURST_WRITE_BUNCHES = 34

# Warning of the model for an edge within 1 ns of a bunch edge
NEAR_EDGE = "pulse edge within 1 ns of a bunch edge"

# Largest offset of a DLL tap from its place among equal taps, within one unit (81.4 ps), and the least
# delay between two taps
TAP_OFFSET_PS = 81
TAP_STEP_PS = 4


def case(seed):
    def register(function):
        CASES[function.__name__.removeprefix("case_")] = (function, seed)
        return function

    return register


class Interpolator:
    """Clocks of one case and pulses with bubbles, each channel kept quiet long enough after its hit."""

    def __init__(self, scenario, skew=None):
        self.scenario = scenario
        self.writer = scenario.writer
        self.rng = scenario.rng
        rng = self.rng
        self.core_phase = rng.randint(100, CORE_PS - 100)
        self.dll = rng.randint(-int(6 * UNIT_PS), int(6 * UNIT_PS))
        self.skew = skew if skew is not None else rng.choice((-1, 1)) * rng.randint(300, 1850)
        self.writer.clocks(self.core_phase, self.dll, self.skew)

        # Draw the taps from a generator of their own, seeded from the state of the case's generator without
        # drawing from it, so that the taps change no other line of a case
        self.tap_offsets = draw_tap_offsets(random.Random(repr(rng.getstate())))
        self.writer.add(0, "taps " + " ".join(str(offset) for offset in self.tap_offsets))
        self.free_from = {}
        self.edges = 0
        self.near = 0

    def bubbles(self):
        """No bubble, or one next to either transition or both."""
        draw = self.rng.random()
        if draw < 0.4:
            return 0
        flips = 0
        if draw < 0.8:
            flips |= self.rng.choice(FALL_BUBBLES)
        if draw > 0.6:
            flips |= self.rng.choice(RISE_BUBBLES)
        return flips

    def free(self, channel, bunch):
        return bunch >= self.free_from.get(channel, 0)

    def pulse(self, bunch, channel, offset, width=3000, flips=None, spacing=SPACING):
        """One pulse, offset and width in ps; the offset may run past the bunch."""
        while offset >= BUNCH_PS:
            bunch += 1
            offset -= BUNCH_PS
        if not self.free(channel, bunch):
            raise ValueError(f"channel {channel} pulsed again at bunch {bunch} within {SPACING} bunches")
        flips = self.bubbles() if flips is None else flips
        self.writer.pulse(bunch, channel, offset / 1000, width / 1000, flips)
        for edge in (offset, offset + width):
            self.near += edge % BUNCH_PS < 1000 or edge % BUNCH_PS > BUNCH_PS - 1000
        self.free_from[channel] = bunch + spacing
        self.edges += 1
        self.scenario.last_activity = max(self.scenario.last_activity, bunch)
        return bunch

    def stored(self, bunch, channel, charge=None):
        scenario = self.scenario
        charge = charge if charge is not None else scenario.rng.randint(600, 3300)
        scenario.writer.amem(bunch, channel, charge, scenario.rng.randint(100, 3000))

    def hit(self, bunch, channels, offsets=None, flips=None):
        """Mid-bunch pulses on some channels, with their stored values."""
        for index, channel in enumerate(channels):
            offset = offsets[index] if offsets else self.rng.randint(1200, 20500)
            width = self.rng.randint(1500, min(3000, BUNCH_PS - 1000 - offset))
            self.pulse(bunch, channel, offset, width, flips)
            self.stored(bunch, channel)

    def free_channels(self, bunch, count):
        choices = [channel for channel in range(CHANNELS) if self.free(channel, bunch)]
        return self.rng.sample(choices, min(count, len(choices)))

    def traffic(self, start, stop, latency, rate=0.2, channels=(1, 3), offsets=(1200, 20500)):
        """Random hits, accepted as often as the uplink allows; returns the number of accepts."""
        accepts = 0
        next_accept = start
        for bunch in range(start, stop):
            if self.rng.random() >= rate:
                continue
            chosen = self.free_channels(bunch, self.rng.randint(*channels))
            if not chosen:
                continue
            self.hit(bunch, chosen, offsets=[self.rng.randint(*offsets) for _ in chosen])
            if bunch >= next_accept and self.rng.random() < 0.5:
                self.scenario.accept(bunch + latency)
                accepts += 1
                next_accept = bunch + ACCEPT_SPACING + self.rng.randint(0, 40)
        return accepts

    def near_edge(self, reference, low, high):
        """An offset in ps from a bunch edge, within [low, high] units of a reference edge and clear of the flops."""
        while True:
            offset = reference + int(self.rng.uniform(low, high) * UNIT_PS)
            if abs(offset) >= FLOP_MARGIN_PS and abs(offset) <= CORE_PS:
                return offset

    def epilogue(self, columns=0):
        scenario = self.scenario
        quiet = scenario.last_activity + 500 + COLUMN_BUNCHES * max(columns, scenario.columns)
        scenario.epilogue(quiet=quiet)


def draw_tap_offsets(rng):
    """Offsets in ps of the DLL taps from equal taps, tap 0 at the DLL skew, each tap later than the one before."""
    offsets = [0]
    for _tap in range(1, TAPS):
        lowest = max(-TAP_OFFSET_PS, offsets[-1] - int(UNIT_PS) + TAP_STEP_PS)
        offsets.append(rng.randint(lowest, TAP_OFFSET_PS))
    return offsets


def prologue(scenario, latency, settings=(), resolution=8, skew=None):
    scenario.resolution = resolution
    interpolator = Interpolator(scenario, skew)
    base = [("LATENCY", latency), ("RESOLUTION", resolution), ("FINE_CTRL", 1)]
    start = scenario.prologue(base + list(settings))
    return interpolator, start


# Cases


@case(seed=60)
def case_fine_random(scenario):
    latency = 12
    interpolator, start = prologue(scenario, latency, [("TRIG_CTRL", 1)])
    writer = scenario.writer
    accepts = interpolator.traffic(start, start + 1500, latency)

    # Two hits whose tap patterns have no valid transition, and a bunch whose reference has none
    bunch = start + 1600
    interpolator.hit(bunch, interpolator.free_channels(bunch, 2), flips=BAD_PATTERN)
    scenario.accept(bunch + latency)
    bunch += 100
    writer.reference_flips(bunch, BAD_PATTERN)
    interpolator.hit(bunch, interpolator.free_channels(bunch, 2), offsets=[9000, 13000])
    scenario.accept(bunch + latency)

    # An external trigger gives hits with no edge and no stamp
    bunch += 100
    writer.ext(bunch, 4.0, 8.0)
    interpolator.hit(bunch, interpolator.free_channels(bunch, 2))
    scenario.accept(bunch + latency)

    # The reference skew drifts to the other sign
    bunch += 100
    writer.skew(bunch, -interpolator.skew)
    accepts += interpolator.traffic(bunch + 10, bunch + 1500, latency)
    interpolator.epilogue()
    return {"frames": accepts + 3, "fine": {"bad_taps": (3, 3), "no_stamp_frames": (2, 3), "no_bunch": 2}}


@case(seed=61)
def case_fine_edge(scenario):
    latency = 10
    rng = scenario.rng
    interpolator, start = prologue(scenario, latency, [("WINDOW", 1)], skew=rng.randint(1500, 1850))
    bunch = start
    events = 0
    near = 0

    # Leading edges within one core period of a bunch edge, on either side, accepted with the bunch before
    for index in range(40):
        if index == 20:
            scenario.writer.skew(bunch, -rng.randint(1500, 1850))
            bunch += 2
        skew = interpolator.skew if index < 20 else -interpolator.skew
        channels = interpolator.free_channels(bunch - 1, 4)
        for channel in channels:
            offset = rng.randint(-CORE_PS, CORE_PS)
            if abs(offset) < FLOP_MARGIN_PS:
                offset = FLOP_MARGIN_PS if offset >= 0 else -FLOP_MARGIN_PS
            if rng.random() < 0.5:
                offset = interpolator.near_edge(skew, -GUARD + 1, GUARD - 1)
            hit_bunch = interpolator.pulse(bunch - 1, channel, BUNCH_PS + offset, 3000)
            interpolator.stored(hit_bunch, channel)
            near += abs(offset) < 1000
        scenario.accept(bunch + latency, columns=2)
        events += 1
        bunch += 2 * ACCEPT_SPACING
    interpolator.epilogue()
    return {"frames": events, "near_edges": interpolator.near, "fine": {"negative": 1, "beyond": 1}}


@case(seed=62)
def case_fine_burst(scenario):
    latency = 10
    interpolator, start = prologue(scenario, latency, [("WINDOW", 1)])
    bunch = start
    near = 0

    # Every channel within the guard of one reference edge, the edges on both sides of the bunch edge
    for _burst in range(8):
        for channel in range(CHANNELS):
            offset = interpolator.near_edge(interpolator.skew, -GUARD + 1, GUARD - 1)
            hit_bunch = interpolator.pulse(bunch - 1, channel, BUNCH_PS + offset, 3000)
            interpolator.stored(hit_bunch, channel)
            near += abs(offset) < 1000
        scenario.accept(bunch + latency, columns=2)
        bunch += 4 * ACCEPT_SPACING
    interpolator.epilogue()
    return {"frames": 8, "near_edges": interpolator.near, "fine": {"stamps": 8 * 64, "no_stamp_frames": (0, 0)}}


@case(seed=63)
def case_fine_clear_edge(scenario):
    latency = 10
    rng = scenario.rng
    interpolator, start = prologue(scenario, latency, [("WINDOW", 3)])
    bunch = start
    events = 0

    # A burst on every channel, then a second edge on each channel around the time its register is cleared
    for _round in range(8):
        interpolator.hit(bunch, range(CHANNELS), offsets=[rng.randint(8000, 12000) for _ in range(CHANNELS)])
        scenario.accept(bunch + latency, columns=1)
        for channel in range(CHANNELS):
            interpolator.free_from[channel] = bunch + 2
        for channel in range(CHANNELS):
            second = bunch + 2 + rng.randint(0, 7)
            interpolator.pulse(second, channel, rng.randint(1200, 20500), rng.randint(1500, 3000))
            interpolator.stored(second, channel)
        scenario.accept(bunch + 5 + latency, columns=4)
        scenario.accept(bunch + 9 + latency, columns=4)
        events += 3
        bunch += 8 * ACCEPT_SPACING
    interpolator.epilogue()
    return {"frames": events, "fine": {"open": 100}}


@case(seed=64)
def case_fine_full_reg(scenario):
    latency = 10
    rng = scenario.rng
    interpolator, start = prologue(scenario, latency)
    bunch = start
    events = 0

    # A second edge 1 ns after the first pulse falls, while the register still holds the first edge
    for _event in range(40):
        for channel in interpolator.free_channels(bunch, rng.randint(1, 3)):
            offset = rng.randint(1200, 18000)
            interpolator.pulse(bunch, channel, offset, 1000)
            interpolator.free_from[channel] = bunch
            interpolator.pulse(bunch, channel, offset + 2000, rng.randint(1000, 2500))
            interpolator.stored(bunch, channel)
        scenario.accept(bunch + latency)
        events += 1
        bunch += ACCEPT_SPACING + rng.randint(0, 40)
    interpolator.epilogue()
    return {"frames": events, "fine": {"ignored": 40}}


@case(seed=65)
def case_fine_lock(scenario):
    latency = 12
    rng = scenario.rng
    interpolator, start = prologue(scenario, latency)
    writer = scenario.writer
    accepts = interpolator.traffic(start, start + 800, latency)

    # The lock falls in traffic, stays low for 300 bunches and returns; later a loss of 20 bunches
    fall = start + 800
    writer.lock(fall, rng.randint(1000, 24000) / 1000, 0)
    accepts += interpolator.traffic(fall + 1, fall + 300, latency)
    writer.lock(fall + 300, rng.randint(1000, 24000) / 1000, 1)
    accepts += interpolator.traffic(fall + 301, fall + 1000, latency)
    fall += 1000
    writer.lock(fall, rng.randint(1000, 24000) / 1000, 0)
    accepts += interpolator.traffic(fall + 1, fall + 20, latency)
    writer.lock(fall + 20, rng.randint(1000, 24000) / 1000, 1)
    accepts += interpolator.traffic(fall + 21, fall + 700, latency)
    interpolator.epilogue()
    return {"frames": accepts, "fine": {"lock_losses": 2}}


@case(seed=66)
def case_fine_time_src(scenario):
    latency = 8
    interpolator, start = prologue(scenario, latency)
    writer = scenario.writer
    accepts = interpolator.traffic(start, start + 300, latency)
    bunch = start + 400

    # Each value is written first and taken at the next RESYNC, with events accepted just before it
    for value in (0, 1, 0, 1):
        stop = writer.write(bunch, "FINE_CTRL", value)
        accepts += interpolator.traffic(stop + 10, stop + 200, latency, rate=0.5)
        writer.command(stop + 200 + latency + 2, "RESYNC")
        accepts += interpolator.traffic(stop + 200 + latency + 4, stop + 400, latency, rate=0.5)
        bunch = stop + 600
    interpolator.epilogue()
    return {"frames": accepts, "time_sources": "both"}


@case(seed=67)
def case_fine_latency1(scenario):
    latency = 1
    rng = scenario.rng
    settings = [("RAMP_RESET", 2), ("RAMP_SETTLE", 1)]
    interpolator, start = prologue(scenario, latency, settings)
    bunch = start
    events = 0

    # A calibration pulse on every channel with small charges, so the charge run ends within a few counts,
    # in every third group alone and otherwise on 60 channels between two columns of one hit each
    for index in range(18):
        spare = [60 + (index % 2) * 2, 61 + (index % 2) * 2]
        burst = range(CHANNELS) if index % 3 == 0 else [channel for channel in range(60)]
        if index % 3:
            interpolator.hit(bunch - 3, spare[:1])
            scenario.accept(bunch - 3 + latency)
            events += 1
        interpolator.hit(bunch, burst, offsets=[rng.randint(2000, 12000) for _ in burst])
        for channel in burst:
            interpolator.stored(bunch, channel, charge=rng.randint(40, 120))
        scenario.accept(bunch + latency)
        events += 1
        if index % 3:
            interpolator.hit(bunch + 2, spare[1:])
            scenario.accept(bunch + 2 + latency)
            events += 1
        bunch += 4 * ACCEPT_SPACING
    interpolator.epilogue()
    return {"frames": events, "fine": {"no_stamp_frames": (0, 0), "open": 0}}


def soft_reset_traffic(scenario, bits):
    latency = 40
    rng = scenario.rng
    interpolator, start = prologue(scenario, latency)
    writer = scenario.writer
    accepts = interpolator.traffic(start, start + 600, latency)

    # Hits keep coming up to the write; a core soft reset finds a pending column
    quiet = start + 800
    span = i2c_write_stop(1) + STOP_DETECT_BUNCHES
    pins = quiet + i2c_write_stop(1)
    first = quiet + span + HANDSHAKE_BUNCHES + 1
    for bunch in range(quiet - 100, pins - 60, 3):
        interpolator.hit(bunch, interpolator.free_channels(bunch, 1))
    if bits & 2:
        bunch = pins - 10
        interpolator.hit(bunch, interpolator.free_channels(bunch, 3))
        scenario.accept(bunch + latency)
        accepts += 1
    writer.write(quiet, "SOFT_RESET", bits, span=span)

    # Two pulses a bunch through the handshake, clear of the guards, so that the bunches without a column
    # message have hits. For the core, a pulse every 4 ns from 9 to 17 bunches after the STOP instead, where
    # the handshake can end, so some edge meets the first core cycle out of reset.
    if bits & 1:
        spread = pins - 2
        channels = interpolator.free_channels(spread, 2 * (first + 1 - spread))
        for index, channel in enumerate(channels):
            offset = index * BUNCH_PS // 2 + 6000 + rng.randint(0, 400) - (index % 2) * 1500
            interpolator.pulse(spread, channel, offset, 1500)
    else:
        channels = interpolator.free_channels(pins + 9, 48)
        for index, channel in enumerate(channels):
            offset = 1500 + 4000 * (index % 6) + rng.randint(0, 300)
            interpolator.pulse(pins + 9 + index // 6, channel, offset, 1500)

    # An accept and hits in the first bunch the handshake allows, FINE_CTRL written and read back as soon as
    # the bus is free, and traffic after it
    interpolator.hit(first, interpolator.free_channels(first, 2))
    scenario.accept(first + latency)
    bus_free = quiet + i2c_write_stop(1) + I2C_BUS_FREE_BUNCHES + 8
    stop = writer.write(bus_free, "FINE_CTRL", 1)
    scenario.cursor = writer.read(stop + 100, "FINE_CTRL") + 100
    accepts += 1 + interpolator.traffic(first + 3, first + 900, latency)
    interpolator.epilogue()
    return {"frames": accepts}


@case(seed=68)
def case_fine_sreset_bunch(scenario):
    expect = soft_reset_traffic(scenario, 1)
    expect["fine"] = {"no_bunch": 1}
    return expect


@case(seed=69)
def case_fine_sreset_core(scenario):
    expect = soft_reset_traffic(scenario, 2)
    expect["fine"] = {"no_stamp_frames": (1, 1000)}
    return expect


@case(seed=72)
def case_fine_tp(scenario):
    latency = 10
    rng = scenario.rng
    interpolator, start = prologue(scenario, latency)
    writer = scenario.writer
    stop = writer.write(start, "TP_CTRL", 1 | 45 << 8)
    writer.command(stop + 200, "RESYNC")
    pulses = Pulses(scenario)
    accepts = 0
    next_accept = stop + 300

    # Pulses of exact TOT whose leading edges follow the core clock, each channel kept quiet after its hit
    for bunch in range(stop + 300, stop + 3000):
        if rng.random() >= 0.2:
            continue
        chosen = [channel for channel in interpolator.free_channels(bunch, rng.randint(1, 3))
                  if pulses.free(channel, bunch)]
        for channel in chosen:
            high = rng.randint(2, 40)
            offset = rng.randint(3000, 12000)
            while not (tot_edge_clear(interpolator, bunch, offset) and edges_clear(bunch, offset / 1000, high)):
                offset += 37
            pulses.add(bunch, channel, offset / 1000, high)
            interpolator.free_from[channel] = bunch + SPACING
            interpolator.stored(bunch, channel)
        if chosen and bunch >= next_accept and rng.random() < 0.5:
            scenario.accept(bunch + latency)
            accepts += 1
            next_accept = bunch + ACCEPT_SPACING + rng.randint(0, 40)
    interpolator.epilogue()
    return {"frames": accepts, "tp_words": 1000}


@case(seed=73)
def case_fine_contention(scenario):
    latency = 50
    rng = scenario.rng
    settings = [("WINDOW", 1), ("RAMP_RESET", 2), ("RAMP_SETTLE", 1), ("DERAND_HW", 511)]
    interpolator, start = prologue(scenario, latency, settings)
    writer = scenario.writer
    queued = 7
    rounds = 4
    bursts = []

    # Give every channel a small charge, so that each charge run ends within a few counts and the drains of the
    # queued columns follow each other
    for channel in range(CHANNELS):
        writer.amdef(start, channel, rng.randint(40, 120), rng.randint(100, 3000))

    # Each round queues single-column events whose conversions run from about 20 bunches before a burst on
    # every channel inside the guard, so its 128 writes meet drains back to back while the uplink reads out the
    # first frames. The burst's two columns are accepted after them.
    burst = start + 200
    for _round in range(rounds):
        for index in range(queued):
            hit_bunch = burst - 74 + 2 * index
            for channel in interpolator.free_channels(hit_bunch, 2):
                interpolator.pulse(hit_bunch, channel, rng.randint(1200, 18000), rng.randint(1500, 3000))
                interpolator.stored(hit_bunch, channel, charge=rng.randint(40, 120))
            scenario.accept(hit_bunch + latency)
        for channel in range(CHANNELS):
            offset = interpolator.near_edge(interpolator.skew, -GUARD + 1, GUARD - 1)
            hit_bunch = interpolator.pulse(burst - 1, channel, BUNCH_PS + offset, 3000)
            interpolator.stored(hit_bunch, channel, charge=rng.randint(40, 120))
        scenario.accept(burst + latency, columns=2)
        bursts.append(burst)
        burst += 900
    interpolator.epilogue()
    return {"frames": rounds * (queued + 1), "near_edges": interpolator.near, "sending": bursts,
            "fine": {"stamps": rounds * (CHANNELS + 2 * queued), "no_stamp_frames": (0, 0)}}


def tot_edge_clear(interpolator, bunch, offset):
    """A tot pulse starts at the first rising core edge after its offset, so keep the offset off that edge."""
    time = bunch * BUNCH_PS + offset - interpolator.core_phase
    return 40 <= time % CORE_PS <= CORE_PS - 40


# Checks of each case against its intent


def fine_check(name, expect, ideal, estimate, comparison):
    errors = []
    near = [text for text in ideal.stim.warnings if NEAR_EDGE in text]
    others = [text for text in ideal.stim.warnings if NEAR_EDGE not in text]
    ideal.stim.warnings = others
    tp_warnings = [text for text in others if "tot pulse edge" in text]
    if tp_warnings:
        errors.append(f"{len(tp_warnings)} tot pulse edges near a bunch edge")
    if len(near) > 2 * expect.get("near_edges", 0):
        errors.append(f"{len(near)} pulse edges near a bunch edge, expected at most {2 * expect.get('near_edges', 0)}")
    errors += check(name, expect, ideal, estimate, comparison)
    ideal.stim.warnings = near + others

    fine = ideal.stim.fine_model()
    alternatives, headers, counters, bounds = ideal.fine_outputs
    stamps = [signed_stamp(options[0]) for event in ideal.events for _b, _c, hit, options, _w in event.fine_items
              if hit and options[0] != NO_STAMP]
    flagged = sum(1 for event in ideal.events if (event.words[1] >> 19) & 1)
    sources = [(event.words[0] >> 27) & 1 for event in ideal.events]
    wanted = expect.get("fine", {})
    if not counters:
        errors.append("the interpolator counters are never read")
    if "bad_taps" in wanted and bounds["CNT_FINE_BAD_TAPS"] != wanted["bad_taps"]:
        errors.append(f"CNT_FINE_BAD_TAPS {bounds['CNT_FINE_BAD_TAPS']}, expected {wanted['bad_taps']}")
    if "lock_losses" in wanted and bounds["CNT_FINE_LOCK_LOSS"] != (wanted["lock_losses"],) * 2:
        errors.append(f"CNT_FINE_LOCK_LOSS {bounds['CNT_FINE_LOCK_LOSS']}, expected {wanted['lock_losses']}")
    if "no_bunch" in wanted and bounds["CNT_FINE_NO_BUNCH"][0] < wanted["no_bunch"]:
        errors.append(f"CNT_FINE_NO_BUNCH {bounds['CNT_FINE_NO_BUNCH']}, expected at least {wanted['no_bunch']}")
    if "no_stamp_frames" in wanted:
        low, high = wanted["no_stamp_frames"]
        if not low <= flagged <= high:
            errors.append(f"{flagged} frames with no_stamp, expected {low} to {high}")
    if "stamps" in wanted and len(stamps) < wanted["stamps"]:
        errors.append(f"{len(stamps)} stamps, expected {wanted['stamps']}")
    if "open" in wanted:
        if wanted["open"] == 0 and alternatives:
            errors.append(f"{len(alternatives)} time fields left open, expected none")
        elif len(alternatives) < wanted["open"]:
            errors.append(f"{len(alternatives)} time fields left open, expected at least {wanted['open']}")
    if "ignored" in wanted and fine.totals["edges ignored while full"] < wanted["ignored"]:
        ignored = fine.totals["edges ignored while full"]
        errors.append(f"{ignored} edges meet a full register, expected {wanted['ignored']}")
    if wanted.get("negative") and not any(stamp < 0 for stamp in stamps):
        errors.append("no stamp before its reference edge")
    if wanted.get("beyond") and not any(stamp >= 308 for stamp in stamps):
        errors.append("no stamp beyond the next reference edge")
    changes = set(zip(sources, sources[1:]))
    if expect.get("time_sources") == "both" and not changes >= {(0, 1), (1, 0)}:
        errors.append("the time source does not change both ways between frames")
    if stamps and not min(stamps) >= -GUARD:
        errors.append(f"stamp {min(stamps)} below the range")
    if "sending" in expect:
        errors += sending_checks(expect["sending"], estimate)
    if "tp_words" in expect:
        data = sum(1 for _described, words, _group in ideal.tp.lines.values() if words[0] != 0x8FFFFFFF)
        if data < expect["tp_words"]:
            errors.append(f"{data} link words describe a bunch, expected at least {expect['tp_words']}")
    summary = (f"{len(stamps)} stamps, {len(alternatives)} open fields, {len(headers)} open headers, "
               f"{flagged} flagged frames")
    return errors, summary


def sending_checks(bursts, estimate):
    """The timing estimate has a frame on the uplink through the writes of every burst."""
    errors = []
    spans = [event.sent for event in estimate.events if event.sent]
    for burst in bursts:
        idle = [bunch for bunch in range(burst, burst + BURST_WRITE_BUNCHES)
                if not any(first <= bunch and (last is None or bunch <= last) for first, last in spans)]
        if idle:
            errors.append(f"the uplink is idle in {len(idle)} bunches of the burst at bunch {burst}")
    return errors


def main():
    args = parse_case_args("Generate the interpolator stimulus cases")

    def generate(name, function, seed):
        expect, (ideal, estimate, comparison), size, size_errors = model_case("gen_fine_cases.py", name, function,
                                                                            seed, args)
        errors, summary = fine_check(name, expect, ideal, estimate, comparison)
        errors += size_errors
        print(f"  {'PASS' if not errors else 'FAIL'}  {name:18s} {len(ideal.events):4d} frames  {summary}  "
              f"end {ideal.stim.end}  {size} bytes")
        return errors

    return run_cases("gen_fine_cases", CASES, args.case or list(CASES), generate)


if __name__ == "__main__":
    sys.exit(main())
