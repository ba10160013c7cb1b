#!/usr/bin/env python3
# Gain selection stimulus cases

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from case_command import model_case, parse_case_args, run_cases  # noqa: E402
import numpy  # noqa: E402
from gen_cases import check, stats_control  # noqa: E402
from gen_fine_cases import COLUMN_BUNCHES as FINE_COLUMN_BUNCHES, Interpolator, fine_check  # noqa: E402
from gr_model import (  # noqa: E402
    CHANNELS,
    CODE_BITS,
    GAIN_AUTO,
    GAIN_EXTERNAL,
    GAIN_HIGH,
    GAIN_LOW,
    HANDSHAKE_BUNCHES,
    HIGH_GAIN,
    LOW_GAIN,
    REG,
    TARGET_STATS,
    pedestal_finalize,
    ped_entry,
)
from gr_stim import (  # noqa: E402
    I2C_BUS_FREE_BUNCHES,
    STOP_DETECT_BUNCHES,
    column_bunches,
    exact_value,
    i2c_write_stop,
    stored_value,
)

CASES = {}

GAIN_CTRL = REG["GAIN_CTRL"][0]

# Switch levels on the 8-bit step and off it; they share the upper byte of GAIN_CTRL
SWITCH_ON_STEP = 0xA00
SWITCH_OFF_STEP = 0xA05
SWITCH_RESET = 0xF00

# Stored values from here to the full scale would fire on the last counts, so the front end saturates them
SATURATION = 4064.0

# A sample that never fires its comparator
OVERFLOW = (4800.0, 0.5)
STUCK = (-1.0, 0.5)


def case(seed):
    def register(function):
        CASES[function.__name__.removeprefix("case_")] = (function, seed)
        return function

    return register


def gain_ctrl(mode, switch):
    return switch << 4 | mode


def step(resolution):
    return 1 << (CODE_BITS - resolution)


def full_scale(resolution):
    return ((1 << resolution) - 1) << (CODE_BITS - resolution)


class FrontEnd:
    """Pedestal of each channel and gain and gain ratio of each channel, listed in the stimulus header.

    A charge is in low-gain LSB above the pedestal at 12-bit weight, so a channel stores its low-gain
    pedestal plus the charge and its high-gain pedestal plus the ratio times the charge. Each sample is
    written at the nearest value whose code is exact at every resolution, or as an overflow from the
    saturation level on.
    """

    def __init__(self, scenario, ratios=(6.0, 12.0)):
        rng = scenario.rng
        self.scenario = scenario
        self.writer = scenario.writer
        self.ped_high = [round(rng.uniform(160.0, 320.0), 1) for _ in range(CHANNELS)]
        self.ped_low = [round(rng.uniform(80.0, 200.0), 1) for _ in range(CHANNELS)]
        self.ratio = [round(rng.uniform(*ratios), 2) for _ in range(CHANNELS)]
        self.writer.comment("front end per channel: high-gain pedestal, low-gain pedestal (12-bit LSB), gain ratio")
        for channel in range(CHANNELS):
            self.writer.comment(
                f"  channel {channel:2d}: {self.ped_high[channel]:6.1f} {self.ped_low[channel]:6.1f} "
                f"{self.ratio[channel]:5.2f}"
            )

    def high(self, channel, charge):
        return self.ped_high[channel] + self.ratio[channel] * charge

    def low(self, channel, charge):
        return self.ped_low[channel] + charge

    def charge_for_high(self, channel, value):
        return (value - self.ped_high[channel]) / self.ratio[channel]

    def charge_for_low(self, channel, value):
        return value - self.ped_low[channel]

    @staticmethod
    def exact(value):
        if value >= SATURATION:
            return (max(value, OVERFLOW[0]), OVERFLOW[1])
        return stored_value(max(0.0, value))

    def samples(self, channel, charge):
        """Exact high-gain and low-gain samples of a charge."""
        return self.exact(self.high(channel, charge)), self.exact(self.low(channel, charge))

    def time(self):
        return stored_value(self.scenario.rng.randint(100, 3000))

    def default(self, channel, bunch=0):
        high, low = self.samples(channel, 0.0)
        self.writer.amdualdef(bunch, channel, high, low, self.time())

    def store(self, bunch, channel, charge=None, high=None, low=None):
        """One capture's samples: from a charge, or given (value, delay) samples that override it."""
        if charge is not None:
            from_charge = self.samples(channel, charge)
            high = high or from_charge[0]
            low = low or from_charge[1]
        self.writer.amdual(bunch, channel, high, low, self.time())

    def random_charge(self, channel, overflow=0.25):
        """A charge spanning both gains: the high gain in range, or past its full scale with the low gain in range."""
        rng = self.scenario.rng
        top_high = self.charge_for_high(channel, 3900.0)
        if rng.random() < overflow:
            return rng.uniform(self.charge_for_high(channel, 4200.0), self.charge_for_low(channel, 3800.0))
        return rng.uniform(0.0, top_high)


class GainControl:
    """GAIN_CTRL as written, so that a change writes only the bytes it needs."""

    def __init__(self, writer, mode, switch):
        self.writer = writer
        self.value = gain_ctrl(mode, switch)

    def setting(self):
        return ("GAIN_CTRL", self.value)

    def write(self, bunch, mode=None, switch=None, extra=0):
        old = self.value
        mode = old & 3 if mode is None else mode
        switch = old >> 4 if switch is None else switch
        self.value = gain_ctrl(mode, switch) | extra
        changed = [index for index in range(2) if (old ^ self.value) >> (8 * index) & 0xFF]
        if len(changed) == 2:
            return self.writer.write(bunch, "GAIN_CTRL", self.value)
        index = changed[0] if changed else 0
        return self.writer.write(bunch, GAIN_CTRL + index, self.value >> (8 * index) & 0xFF, nbytes=1)


def dual_hit(scenario, front_end, bunch, channels, charges=None):
    """Discriminator pulses with each channel's two samples and time."""
    for index, channel in enumerate(channels):
        for neighbour in (bunch - 1, bunch + 1):
            if scenario.last_pulse.get((channel, neighbour)):
                raise ValueError(f"channel {channel} pulsed in adjacent bunches {neighbour} and {bunch}")
        scenario.last_pulse[(channel, bunch)] = True
        scenario.writer.pulse(bunch, channel)
        charge = charges[index] if charges else front_end.random_charge(channel)
        front_end.store(bunch, channel, charge)
    scenario.last_activity = max(scenario.last_activity, bunch)


def dual_events(scenario, front_end, start, count, latency, spacing, channels_per_hit=(1, 3)):
    """Hits on random channels with charges spanning both gains, each accepted after the latency."""
    rng = scenario.rng
    bunch = start
    for _ in range(count):
        dual_hit(scenario, front_end, bunch, rng.sample(range(CHANNELS), rng.randint(*channels_per_hit)))
        scenario.accept(bunch + latency)
        bunch += spacing
    return bunch


def short_status_read(scenario, settle=1000):
    """Statistics control and status through the indirect window, reading the two low bytes of IND_DATA."""
    writer = scenario.writer
    stop = writer.write(scenario.cursor, "IND_ADDR", TARGET_STATS << 12) + 20
    stop = writer.write(stop, "IND_CMD", 1) + settle
    scenario.cursor = writer.read(stop, REG["IND_DATA"][0], 2) + 100
    return scenario.cursor


def wait_columns(scenario, bunch, resolution, columns):
    """Move the cursor past the conversion of the last columns and a finalization."""
    scenario.cursor = max(scenario.cursor, bunch + 200 + columns * column_bunches(resolution) + 600)
    scenario.columns = 0
    scenario.last_activity = scenario.cursor


# Frame words


def channel_words(event):
    """(column, channel, hit, gain, charge, time) of every channel word of a frame."""
    words = event.words
    found = []
    index = 2
    column = -1
    while index < len(words) - 2:
        kept = words[index] & 0x7F
        column += 1
        for word in words[index + 1 : index + 1 + kept]:
            found.append((column, word >> 26, word >> 25 & 1, word >> 24 & 1, word >> 12 & 0xFFF, word & 0xFFF))
        index += 1 + kept
    return found


def column_modes(event):
    words = event.words
    modes = []
    index = 2
    while index < len(words) - 2:
        modes.append(words[index] >> 26 & 3)
        index += 1 + (words[index] & 0x7F)
    return modes


# Cases


def switch_column(scenario, front_end, bunch, resolution, switch):
    """Every channel of one capture: codes one below, at and one above SWITCH, and charges spanning both gains.

    Returns the gain each of the codes around SWITCH must pick.
    """
    rng = scenario.rng
    first = -(-switch // step(resolution))
    picks = {}
    for position, offset in enumerate((-1, 0, 1)):
        code = first + offset
        for channel in range(4 * position, 4 * position + 4):
            high = exact_value(code, resolution)
            low = front_end.exact(front_end.low(channel, front_end.charge_for_high(channel, high[0])))
            front_end.store(bunch, channel, high=high, low=low)
            picks[channel] = LOW_GAIN if code * step(resolution) >= switch else HIGH_GAIN
    for channel in range(12, CHANNELS):
        front_end.store(bunch, channel, front_end.random_charge(channel))
    for channel in rng.sample(range(CHANNELS), 4):
        scenario.writer.pulse(bunch, channel)
    scenario.last_activity = max(scenario.last_activity, bunch)
    return picks


@case(seed=101)
def case_gain_switch(scenario):
    latency = 6
    writer = scenario.writer
    front_end = FrontEnd(scenario)
    control = GainControl(writer, GAIN_AUTO, SWITCH_ON_STEP)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", 8), control.setting()], memory=front_end.default)

    # Each resolution with SWITCH on the 8-bit step and off it, one write per change
    plan = [(8, SWITCH_ON_STEP), (8, SWITCH_OFF_STEP), (9, SWITCH_OFF_STEP), (9, SWITCH_ON_STEP),
            (10, SWITCH_ON_STEP), (10, SWITCH_OFF_STEP), (11, SWITCH_OFF_STEP), (11, SWITCH_ON_STEP),
            (12, SWITCH_ON_STEP), (12, SWITCH_OFF_STEP)]
    bunch = start
    resolution = 8
    picks = []
    for index, (new_resolution, switch) in enumerate(plan):
        if index:
            if new_resolution != resolution:
                stop = writer.write(bunch, "RESOLUTION", new_resolution)
            else:
                stop = control.write(bunch, switch=switch)
            writer.command(stop + 100, "RESYNC")
            bunch = stop + 300
        resolution = new_resolution
        picks.append(switch_column(scenario, front_end, bunch, resolution, switch))
        scenario.accept(bunch + latency)
        bunch += latency + 20
    scenario.epilogue(resolution=12, gain=True)
    return {"frames": len(plan), "columns": len(plan), "resolutions": [entry[0] for entry in plan], "picks": picks,
            "modes": [[GAIN_AUTO]] * len(plan)}


@case(seed=102)
def case_gain_overflow(scenario):
    latency = 6
    resolution = 10
    writer = scenario.writer
    front_end = FrontEnd(scenario)

    # AUTO with the reset SWITCH: only the mode byte is written
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution), (GAIN_CTRL, GAIN_AUTO, 1)],
                              memory=front_end.default)
    control = GainControl(writer, GAIN_AUTO, SWITCH_RESET)
    bunch = start

    def overflow_high(channel):
        return front_end.charge_for_high(channel, 4300.0)

    def column(bunch, high_overflow=(), both_overflow=(), near_full=()):
        picks = {}
        for channel in range(CHANNELS):
            if channel in both_overflow:
                front_end.store(bunch, channel, high=OVERFLOW, low=OVERFLOW)
                picks[channel] = LOW_GAIN
            elif channel in high_overflow:
                front_end.store(bunch, channel, overflow_high(channel))
                picks[channel] = LOW_GAIN
            elif channel in near_full:
                code = (full_scale(scenario.resolution) >> (CODE_BITS - scenario.resolution)) - 2
                high = exact_value(code, scenario.resolution)
                low = front_end.exact(front_end.low(channel, front_end.charge_for_high(channel, high[0])))
                front_end.store(bunch, channel, high=high, low=low)
                picks[channel] = HIGH_GAIN
            else:
                front_end.store(bunch, channel, scenario.rng.uniform(0.0, front_end.charge_for_high(channel, 2000.0)))
                picks[channel] = HIGH_GAIN
        hits = sorted(set(high_overflow) | set(both_overflow) | set(near_full))[:4] or [40]
        for channel in hits:
            writer.pulse(bunch, channel)
        scenario.last_activity = max(scenario.last_activity, bunch)
        scenario.accept(bunch + latency)
        return picks

    picks = []
    scenario.resolution = resolution

    # High-gain overflow with the low gain in range picks the low gain without a fault
    picks.append(column(bunch, high_overflow=range(0, 16)))
    bunch += 400

    # Both gains past full scale: picked low and flagged
    picks.append(column(bunch, both_overflow=(20, 21)))
    bunch += 400
    picks.append(column(bunch, high_overflow=(30, 31, 32), both_overflow=(33,)))
    bunch += 400

    # SWITCH above the full-scale code of 10 bits: codes two below full scale stay high, a timeout picks low
    stop = control.write(bunch, switch=0xFFF)
    writer.command(stop + 100, "RESYNC")
    bunch = stop + 300
    picks.append(column(bunch, high_overflow=(1, 2, 3), both_overflow=(4,), near_full=range(8, 16)))
    bunch += 400

    # At 12 bits the full-scale code equals SWITCH
    stop = writer.write(bunch, "RESOLUTION", 12)
    writer.command(stop + 100, "RESYNC")
    bunch = stop + 300
    scenario.resolution = 12
    picks.append(column(bunch, high_overflow=(5, 6), both_overflow=(7,), near_full=range(16, 24)))
    scenario.epilogue(gain=True)
    return {
        "frames": 5,
        "picks": picks,
        "flag_events": {"conv_timeout": [1, 2, 3, 4]},
        "counters": {"CNT_CONV_TIMEOUT": 4, "CNT_CONV_STUCK": 0},
        "resolutions": [10, 10, 10, 10, 12],
    }


# Faults of one channel, each a high-gain and a low-gain sample, or None for a sample from a charge
FAULTS = {
    "high_stuck": (STUCK, None),
    "low_stuck": (None, STUCK),
    "high_never": (OVERFLOW, None),
    "low_never": (None, OVERFLOW),
    "both_stuck": (STUCK, STUCK),
    "both_never": (OVERFLOW, OVERFLOW),
}

# Flags each fault gives in each mode, and the gain it picks
FAULT_OUTCOMES = {
    GAIN_AUTO: {"high_stuck": ("stuck", 1), "low_stuck": ("stuck", 1), "high_never": ("", 0),
                "low_never": ("", 1), "both_stuck": ("stuck", 1), "both_never": ("timeout", 0)},
    GAIN_HIGH: {"high_stuck": ("stuck", 1), "low_stuck": ("stuck", 1), "high_never": ("timeout", 1),
                "low_never": ("", 1), "both_stuck": ("stuck", 1), "both_never": ("timeout", 1)},
    GAIN_LOW: {"high_stuck": ("stuck", 0), "low_stuck": ("stuck", 0), "high_never": ("", 0),
               "low_never": ("timeout", 0), "both_stuck": ("stuck", 0), "both_never": ("timeout", 0)},
}


@case(seed=103)
def case_gain_cmp_faults(scenario):
    latency = 5
    resolution = 8
    scenario.resolution = resolution
    writer = scenario.writer
    front_end = FrontEnd(scenario)
    control = GainControl(writer, GAIN_AUTO, SWITCH_RESET)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution), control.setting()],
                              memory=front_end.default)
    bunch = start
    flags = {"conv_timeout": [], "conv_stuck": []}
    picks = []
    frame = 0

    def fault_event(bunch, name, channel, outcome):
        nonlocal frame
        high, low = FAULTS[name]
        charge = scenario.rng.uniform(20.0, front_end.charge_for_high(channel, 1500.0))
        front_end.store(bunch, channel, charge, high=high, low=low)
        writer.pulse(bunch, channel)
        scenario.accept(bunch + latency)
        scenario.last_activity = bunch + latency
        flag, gain = outcome
        if flag:
            flags["conv_" + flag].append(frame)
        picks.append({channel: gain})
        frame += 1

    # Every fault on a channel of its own in each mode, SWITCH at its reset value for AUTO
    for mode in (GAIN_AUTO, GAIN_HIGH, GAIN_LOW):
        if mode != GAIN_AUTO:
            stop = control.write(bunch, mode=mode)
            writer.command(stop + 100, "RESYNC")
            bunch = stop + 300
        for index, name in enumerate(FAULTS):
            fault_event(bunch, name, 8 * index + mode, FAULT_OUTCOMES[mode][name])
            bunch += 150

    # SWITCH 0 picks the low gain everywhere, for a stuck high gain as well
    stop = control.write(bunch, mode=GAIN_AUTO, switch=0)
    writer.command(stop + 100, "RESYNC")
    bunch = stop + 300
    fault_event(bunch, "high_stuck", 50, ("stuck", 0))
    bunch += 150
    front_end.store(bunch, 51, 10.0)
    writer.pulse(bunch, 51)
    scenario.accept(bunch + latency)
    picks.append({channel: LOW_GAIN for channel in range(CHANNELS)})
    scenario.last_activity = bunch + latency
    scenario.epilogue(gain=True)
    columns = 3 * len(FAULTS) + 2
    return {
        "frames": columns,
        "flag_events": flags,
        "counters": {"CNT_CONV_TIMEOUT": len(flags["conv_timeout"]), "CNT_CONV_STUCK": len(flags["conv_stuck"])},
        "picks": picks,
    }


@case(seed=104)
def case_gain_modes(scenario):
    latency = 6
    resolution = 10
    scenario.resolution = resolution
    writer = scenario.writer
    front_end = FrontEnd(scenario)

    # Bits 3:2 of GAIN_CTRL are written as ones and read as zeros
    control = GainControl(writer, GAIN_EXTERNAL, 0xC00)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution), ("GAIN_CTRL", control.value | 0xC)],
                              memory=front_end.default)
    rng = scenario.rng
    charges = [[rng.choice((5.0, 60.0, 150.0, 400.0)) + rng.uniform(0.0, 5.0) for _ in range(CHANNELS)]
               for _ in range(3)]
    gains = [0x0F0F_0F0F_0F0F_0F0F, 0xFFFF_0000_FFFF_0000, 0]
    bunch = start
    modes = []
    for mode in (GAIN_EXTERNAL, GAIN_AUTO, GAIN_HIGH, GAIN_LOW):
        if mode != GAIN_EXTERNAL:
            stop = control.write(bunch, mode=mode, extra=0xC)
            writer.command(stop + 100, "RESYNC")
            bunch = stop + 300
        for index, event in enumerate(charges):
            writer.gain(bunch, gains[index])
            writer.gain(bunch + 1, 0)
            for channel in range(CHANNELS):
                front_end.store(bunch, channel, event[channel])
            writer.pulse(bunch, 9 * index + mode)
            scenario.accept(bunch + latency)
            scenario.last_activity = bunch + latency
            modes.append([mode])
            bunch += 400
    scenario.epilogue(gain=True)
    return {"frames": 12, "modes": modes, "both_gains": [3, 4, 5]}


@case(seed=105)
def case_gain_random(scenario):
    latency = 20
    resolution = 10
    scenario.resolution = resolution
    writer = scenario.writer
    rng = scenario.rng
    front_end = FrontEnd(scenario)
    control = GainControl(writer, GAIN_AUTO, 0xB40)
    start = scenario.prologue([("LATENCY", latency), ("WINDOW", 1), ("RESOLUTION", resolution), control.setting()],
                              memory=front_end.default)

    # Random hits on up to four channels, accepted with one or two columns as the uplink allows
    accepts = 0
    next_accept = start
    for bunch in range(start, start + 24000):
        if rng.random() >= 0.04:
            continue
        channels = [channel for channel in rng.sample(range(CHANNELS), rng.randint(1, 4))
                    if not scenario.last_pulse.get((channel, bunch - 1))]
        if not channels:
            continue
        dual_hit(scenario, front_end, bunch, channels)
        if bunch >= next_accept and rng.random() < 0.5:
            scenario.accept(bunch + latency + rng.randint(0, 1))
            accepts += 1
            next_accept = bunch + 550 + rng.randint(0, 100)

        # Move a channel's default now and then, so that unhit channels pick either gain
        if rng.random() < 0.1:
            channel = rng.randrange(CHANNELS)
            high, low = front_end.samples(channel, front_end.random_charge(channel, overflow=0.3))
            writer.amdualdef(bunch + 1, channel, high, low, front_end.time())
    scenario.epilogue(gain=True)
    return {"frames": accepts, "both_gains": "all", "min_frames": 30}


@case(seed=106)
def case_gain_mode_change(scenario):
    latency = 8
    writer = scenario.writer
    rng = scenario.rng
    front_end = FrontEnd(scenario)
    control = GainControl(writer, GAIN_EXTERNAL, 0xA80)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", 10), control.setting()], memory=front_end.default)

    def events(bunch, count, spacing):
        for _ in range(count):
            writer.gain(bunch, rng.getrandbits(64))
            writer.gain(bunch + 1, 0)
            dual_hit(scenario, front_end, bunch, rng.sample(range(CHANNELS), 3))
            scenario.accept(bunch + latency)
            bunch += spacing
        return bunch

    # Events queued on both sides of each RESYNC, the mode changed alone or with the resolution
    bunch = events(start, 2, 400)
    plan = [(GAIN_EXTERNAL, GAIN_AUTO, 10, None), (GAIN_AUTO, GAIN_HIGH, 10, 8), (GAIN_HIGH, GAIN_LOW, 8, None),
            (GAIN_LOW, GAIN_EXTERNAL, 8, 12), (GAIN_EXTERNAL, GAIN_AUTO, 12, 10)]
    modes = [GAIN_EXTERNAL] * 2
    resolutions = [10] * 2
    for old, new, old_resolution, new_resolution in plan:
        stop = control.write(bunch + 500, mode=new)
        if new_resolution is not None:
            stop = writer.write(stop + 20, "RESOLUTION", new_resolution)
        bunch = events(stop + 100, 3, 30)
        writer.command(bunch - 20, "RESYNC")
        bunch = events(bunch, 3, 30)
        bunch += 3 * column_bunches(old_resolution)
        modes += [old] * 3 + [new] * 3
        resolutions += [old_resolution] * 3 + [new_resolution or old_resolution] * 3
    scenario.epilogue(resolution=12, gain=True)
    return {"frames": len(modes), "modes": [[mode] for mode in modes], "resolutions": resolutions}


def pedestal_column(scenario, front_end, bunch, resolution, sigmas, rng):
    """One capture of every channel at its pedestals, each gain's noise scaled by the gain ratio."""
    codes = {}
    top = (1 << resolution) - 3
    for channel in range(CHANNELS):
        noise = rng.normal(0.0, sigmas[channel])
        values = (front_end.high(channel, noise), front_end.low(channel, noise))
        high, low = (int(numpy.clip(numpy.rint(value / step(resolution)), 0, top)) for value in values)
        scenario.writer.amdual(bunch, channel, exact_value(high, resolution), exact_value(low, resolution),
                               front_end.time())
        codes[channel] = (high * step(resolution), low * step(resolution))
    return codes


@case(seed=107)
def case_gain_stats(scenario):
    latency = 6
    resolution = 10
    k = 4
    scenario.resolution = resolution
    writer = scenario.writer
    front_end = FrontEnd(scenario)
    control = GainControl(writer, GAIN_AUTO, SWITCH_RESET)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution), control.setting()],
                              memory=front_end.default)
    rng = numpy.random.default_rng(scenario.rng.randrange(1 << 30))
    sigmas = numpy.array([1.0 + (channel % 6) for channel in range(CHANNELS)])
    enabled = (1 << CHANNELS) - 1 - (0xF << 20)

    # A low-gain run and a high-gain run in AUTO, where pedestal events pick the high gain
    scenario.cursor = start
    scenario.indirect_write_at(TARGET_STATS, 1, enabled)
    samples = {}
    for gain in (LOW_GAIN, HIGH_GAIN):
        scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, gain, start=True))
        bunch = scenario.cursor
        events = (1 << k) + 2
        codes = []
        for index in range(events):
            codes.append(pedestal_column(scenario, front_end, bunch, resolution, sigmas, rng))
            writer.pulse(bunch, (7 * index + gain) % CHANNELS)
            scenario.accept(bunch + latency)
            bunch += 300
        samples[gain] = {channel: [event[channel][1 - gain] for event in codes[: 1 << k]]
                         for channel in range(CHANNELS) if enabled >> channel & 1}
        wait_columns(scenario, bunch, resolution, events)
        short_status_read(scenario)

    # Subtract both gains with the measured pedestals; small charges pick high, large ones low
    stop = writer.write(scenario.cursor, "PED_CTRL", 0b0011)
    writer.command(stop + 100, "RESYNC")
    bunch = stop + 300
    for index in range(4):
        for channel in range(CHANNELS):
            if (channel + index) % 2:
                charge = front_end.charge_for_high(channel, 1500.0 + 30 * channel)
            else:
                charge = front_end.charge_for_high(channel, 4300.0) + 10 * channel
            front_end.store(bunch, channel, charge)
        writer.pulse(bunch, 3 + 11 * index)
        scenario.accept(bunch + latency)
        scenario.last_activity = bunch + latency
        bunch += 400
    scenario.epilogue(gain=True)
    filled = {gain: samples[gain] for gain in samples}
    return {
        "frames": 2 * ((1 << k) + 2) + 4,
        "dual_stats": {"k": k, "filled": filled},
        "finalized": [(False, False, False), (False, False, False)],
        "both_gains": [36, 37, 38, 39],
    }


@case(seed=108)
def case_gain_stats_abort(scenario):
    latency = 6
    resolution = 10
    k = 4
    scenario.resolution = resolution
    writer = scenario.writer
    front_end = FrontEnd(scenario)
    control = GainControl(writer, GAIN_AUTO, SWITCH_RESET)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution), control.setting()],
                              memory=front_end.default)
    rng = numpy.random.default_rng(scenario.rng.randrange(1 << 30))
    sigmas = numpy.array([2.0] * CHANNELS)
    scenario.cursor = start
    scenario.indirect_write_at(TARGET_STATS, 1, (1 << CHANNELS) - 1)

    def events(count, gains=0):
        bunch = scenario.cursor
        for index in range(count):
            if gains:
                writer.gain(bunch, gains)
                writer.gain(bunch + 1, 0)
            pedestal_column(scenario, front_end, bunch, scenario.resolution, sigmas, rng)
            writer.pulse(bunch, (5 * index) % CHANNELS)
            scenario.accept(bunch + latency)
            bunch += 300
        wait_columns(scenario, bunch, scenario.resolution, count)

    def boundary(mode=None, new_resolution=None):
        stop = scenario.cursor
        if mode is not None:
            stop = control.write(stop, mode=mode)
        if new_resolution is not None:
            stop = writer.write(stop + 20, "RESOLUTION", new_resolution)
            scenario.resolution = new_resolution
        writer.command(stop + 100, "RESYNC")
        scenario.cursor = stop + 300

    # A RESYNC that repeats the mode leaves the low-gain run in AUTO going, and it fills
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, LOW_GAIN, start=True))
    events(6)
    boundary()
    events(10)
    short_status_read(scenario)

    # AUTO to EXTERNAL at an unchanged resolution aborts a high-gain run
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, HIGH_GAIN, start=True))
    events(3)
    boundary(mode=GAIN_EXTERNAL)
    short_status_read(scenario)

    # EXTERNAL to HIGH with a new resolution at the same boundary sets both abort bits
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, HIGH_GAIN, start=True))
    events(3, gains=(1 << CHANNELS) - 1)
    boundary(mode=GAIN_HIGH, new_resolution=8)
    short_status_read(scenario)

    # HIGH to LOW, between two dual modes, aborts as well
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, LOW_GAIN, start=True))
    events(2)
    boundary(mode=GAIN_LOW)
    short_status_read(scenario)
    scenario.epilogue(resolution=8)
    return {
        "frames": 24,
        "no_low_picks": True,
        "finalized": [(False, False, False), (True, False, True), (True, True, True), (True, False, True)],
        "stats_reads": [0x042, 0x346, 0x34E, 0x246],
    }


@case(seed=109)
def case_gain_suppression(scenario):
    latency = 6
    resolution = 10
    scenario.resolution = resolution
    tag = resolution - 8
    writer = scenario.writer
    front_end = FrontEnd(scenario, ratios=(7.0, 9.0))
    switch = 0x400

    # Pedestal and threshold of channels 0 and 1 per gain; the high-gain entry of channel 1 is stale
    levels = {}
    table = []
    for channel in (0, 1):
        for gain, margin in ((LOW_GAIN, 300 + 100 * channel), (HIGH_GAIN, 450 + 50 * channel)):
            ped = int(front_end.ped_high[channel] if gain else front_end.ped_low[channel])
            thr = 16 * (ped + margin)
            levels[(gain, channel)] = (ped, thr)
            entry_tag = 4 if (gain, channel) == (HIGH_GAIN, 1) else tag
            table.append((gain, channel, ped_entry(ped=16 * ped, rms=16 * 6, thr=thr, nsig=12, res_tag=entry_tag)))
    control = GainControl(writer, GAIN_AUTO, switch)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution), control.setting(),
                               ("PED_CTRL", 0b1111)], pedestal=table, memory=front_end.default)

    # Each channel below and above the threshold of each gain it picks, two LSB clear of it
    def charge_for(channel, category):
        gain, above = category
        ped, thr = levels[(gain, channel)]
        if gain == HIGH_GAIN:
            value = thr / 16 + 60 if above else thr / 16 - 150
            charge = front_end.charge_for_high(channel, value)
        else:
            value = thr / 16 + 120 if above else thr / 16 - 60
            charge = front_end.charge_for_low(channel, value)
        high, low = front_end.samples(channel, charge)
        code = (high if gain == HIGH_GAIN else low)[0]
        picked = HIGH_GAIN if high[0] < switch else LOW_GAIN
        if picked != gain or abs(16 * code - thr) < 16 * 2 * (1 << (12 - resolution)):
            raise ValueError(f"channel {channel} category {category} does not pick its gain clear of its threshold")
        return charge

    categories = [(HIGH_GAIN, True), (HIGH_GAIN, False), (LOW_GAIN, True), (LOW_GAIN, False)]
    bunch = start
    for index in range(len(categories)):
        for channel in (0, 1):
            category = categories[(index + channel) % len(categories)]
            front_end.store(bunch, channel, charge_for(channel, category))
        writer.pulse(bunch, 0)
        writer.pulse(bunch, 1)
        scenario.accept(bunch + latency)
        scenario.last_activity = bunch + latency
        bunch += 400
    scenario.epilogue(gain=True)
    return {"frames": 4, "kept": [[0], [1], [0], [1]], "kept_of": (0, 1), "flag_events": {"ped_stale": [0, 3]}}


def soft_reset_in_auto(scenario, bits):
    latency = 3
    resolution = 8
    scenario.resolution = resolution
    writer = scenario.writer
    front_end = FrontEnd(scenario)
    control = GainControl(writer, GAIN_AUTO, 0x800)
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution), control.setting()],
                              memory=front_end.default)
    bunch = dual_events(scenario, front_end, start, 4, latency, 300)

    # Hits keep coming up to the write; a core soft reset finds a column in conversion, all of whose channels
    # pick the high gain, because the reset may or may not drain it
    quiet = bunch + 4 * column_bunches(resolution) + 500
    span = i2c_write_stop(1) + STOP_DETECT_BUNCHES
    pins = quiet + i2c_write_stop(1)
    for hit in range(quiet - 40, pins - 20, 4):
        dual_hit(scenario, front_end, hit, [50], [scenario.rng.uniform(0.0, 100.0)])
    if bits & 2:
        for channel in range(CHANNELS):
            front_end.store(pins - 30, channel, scenario.rng.uniform(0.0, front_end.charge_for_high(channel, 1500.0)))
        writer.pulse(pins - 30, 20)
        scenario.accept(pins - 30 + latency)
    writer.write(quiet, "SOFT_RESET", bits, span=span)
    first = quiet + span + HANDSHAKE_BUNCHES + 1

    # An accept and a hit in the first bunch after the handshake; the first event with a column converts in
    # AUTO with both gains picked, and GAIN_CTRL is read back as soon as the bus is free
    dual_hit(scenario, front_end, first, [10, 11, 12, 13], [5.0, 30.0, 300.0, 500.0])
    scenario.accept(first, columns=0)
    dual_hit(scenario, front_end, first + 2, [14, 15], [8.0, 400.0])
    scenario.accept(first + latency)
    scenario.accept(first + 2 + latency)
    bus_free = quiet + i2c_write_stop(1) + I2C_BUS_FREE_BUNCHES + 8
    scenario.cursor = writer.read(bus_free, "GAIN_CTRL") + 100
    dual_events(scenario, front_end, first + 300, 3, latency, 300)
    scenario.epilogue(gain=True)
    before = 4 + (1 if bits & 2 else 0)
    return {
        "frames": before + 6,
        "flag_events": {"soft_reset": [before]},
        "first_after": before + 1,
        "window_high_only": True,
    }


@case(seed=110)
def case_gain_sreset_bunch(scenario):
    return soft_reset_in_auto(scenario, 1)


@case(seed=111)
def case_gain_sreset_core(scenario):
    return soft_reset_in_auto(scenario, 2)


class DualInterpolator(Interpolator):
    """Interpolator hits whose captures carry both gains from the front end."""

    def __init__(self, scenario, front_end):
        super().__init__(scenario)
        self.front_end = front_end

    def stored(self, bunch, channel, charge=None):
        self.front_end.store(bunch, channel, self.front_end.random_charge(channel))


@case(seed=112)
def case_gain_interp(scenario):
    latency = 12
    resolution = 8
    scenario.resolution = resolution
    front_end = FrontEnd(scenario)
    interpolator = DualInterpolator(scenario, front_end)
    control = GainControl(scenario.writer, GAIN_AUTO, 0x900)
    base = [("LATENCY", latency), ("RESOLUTION", resolution), ("FINE_CTRL", 1), control.setting()]
    start = scenario.prologue(base, memory=front_end.default)
    accepts = interpolator.traffic(start, start + 3000, latency)
    quiet = scenario.last_activity + 500 + FINE_COLUMN_BUNCHES * scenario.columns
    scenario.epilogue(quiet=quiet, gain=True)
    return {"frames": accepts, "both_gains": "all", "min_frames": 20}


# Checks of each case against its intent


def gain_check(name, expect, ideal, estimate, comparison):
    errors = check(name, expect, ideal, estimate, comparison)
    events = ideal.events
    for index, wanted in enumerate(expect.get("picks", [])):
        if index >= len(events):
            break
        seen = {channel: gain for _column, channel, _hit, gain, _charge, _time in channel_words(events[index])}
        for channel, gain in wanted.items():
            if seen.get(channel) != gain:
                errors.append(f"frame {index} channel {channel}: gain {seen.get(channel)}, expected {gain}")
    if "modes" in expect:
        seen = [column_modes(event) for event in events]
        wanted = [modes * len(event.columns) if len(modes) == 1 else modes
                  for modes, event in zip(expect["modes"], events)]
        if seen != wanted:
            errors.append(f"column modes {seen}, expected {wanted}")
    both = expect.get("both_gains")
    if both:
        frames = range(len(events)) if both == "all" else both
        gains = {word[3] for index in frames for word in channel_words(events[index])}
        if gains != {LOW_GAIN, HIGH_GAIN}:
            errors.append(f"frames {list(frames)[:6]} pick only gains {sorted(gains)}")
    if "min_frames" in expect and len(events) < expect["min_frames"]:
        errors.append(f"{len(events)} frames, fewer than {expect['min_frames']}")
    if "kept" in expect:
        watched = expect["kept_of"]
        seen = [[word[1] for word in channel_words(event) if word[1] in watched] for event in events]
        if seen != expect["kept"]:
            errors.append(f"kept channels {seen}, expected {expect['kept']}")
    if "first_after" in expect:
        event = events[expect["first_after"]]
        gains = {gain for _column, _channel, _hit, gain, _charge, _time in channel_words(event)}
        if column_modes(event) != [GAIN_AUTO] or gains != {LOW_GAIN, HIGH_GAIN}:
            errors.append(f"first event after the soft reset: modes {column_modes(event)}, gains {sorted(gains)}")
    if expect.get("window_high_only"):
        for window in ideal.windows:
            for event in window["events"]:
                if any(gain == LOW_GAIN for *_rest, gain, _charge, _time in channel_words(event)):
                    errors.append(f"event {event.evnum} of a soft-reset window picks the low gain")
    if "stats_reads" in expect:
        seen = [value for _start, address, count, value, _mask in ideal.read_results
                if address == REG["IND_DATA"][0] and count == 2]
        if seen != expect["stats_reads"]:
            errors.append(f"statistics status reads {[hex(value) for value in seen]}, expected "
                          f"{[hex(value) for value in expect['stats_reads']]}")
    stats = expect.get("dual_stats")
    if stats:
        errors.extend(check_dual_statistics(stats, ideal))
    if expect.get("no_low_picks"):
        if ideal.counters["CNT_GAIN_LOW"]:
            errors.append(f"{ideal.counters['CNT_GAIN_LOW']} low-gain picks, expected none")
    elif ideal.counters["CNT_GAIN_LOW"] == 0 and any(GAIN_AUTO in column_modes(event) for event in events):
        errors.append("no channel picked the low gain in AUTO")
    return errors


def check_dual_statistics(stats, ideal):
    """Finalized entries of each gain against NumPy over the codes of the run's gain."""
    errors = []
    k = stats["k"]
    for gain, filled in stats["filled"].items():
        for channel, samples in filled.items():
            entry = ideal.ped[gain * CHANNELS + channel]
            ped, rms = (entry >> 32) & 0xFFFF, (entry >> 16) & 0xFFFF
            expected = pedestal_finalize(samples, k)
            if (ped, rms) != (expected["ped"], expected["rms"]):
                errors.append(f"gain {gain} channel {channel}: ped {ped} rms {rms}, expected {expected['ped']} "
                              f"{expected['rms']}")
            mean, std = float(numpy.mean(samples)), float(numpy.std(samples))
            if abs(ped / 16 - mean) > 1 / 32 or abs(rms / 16 - std) > 1 / 16 + (1 / (512 * std) if std else 0):
                errors.append(f"gain {gain} channel {channel}: ped {ped / 16:.4f} rms {rms / 16:.4f}, NumPy "
                              f"{mean:.4f} {std:.4f}")
    return errors


def main():
    args = parse_case_args("Generate the gain selection stimulus cases")

    def generate(name, function, seed):
        expect, results, size, size_errors = model_case("gen_gain_cases.py", name, function, seed, args)
        ideal = results[0]
        if name == "gain_interp":
            errors, _summary = fine_check(name, expect, *results)
            errors += [error for error in gain_check(name, expect, *results) if error not in errors]
        else:
            errors = gain_check(name, expect, *results)
        errors += size_errors
        words = sum(len(event.words) for event in ideal.events)
        print(f"  {'PASS' if not errors else 'FAIL'}  {name:18s} {len(ideal.events):4d} frames  {words:5d} words  "
              f"low picks {ideal.counters['CNT_GAIN_LOW']:4d}  end {ideal.stim.end}  {size} bytes", flush=True)
        return errors

    return run_cases("gen_gain_cases", CASES, args.case or list(CASES), generate)


if __name__ == "__main__":
    sys.exit(main())
