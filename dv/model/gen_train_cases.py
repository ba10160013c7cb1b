#!/usr/bin/env python3
# Train-build stimulus cases

import os
import random
import sys
from functools import partial

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from case_command import parse_case_args, run_cases  # noqa: E402
from gr_model import GAIN_AUTO, GAIN_EXTERNAL, GAIN_HIGH, GAIN_LOW, ped_entry  # noqa: E402
from gr_stim import StimWriter, exact_value, number  # noqa: E402
from gr_train_model import (  # noqa: E402
    CHANNELS,
    CHIPS,
    COLUMN_WORDS,
    CONV_FAULT,
    EOE_BITS,
    HEADER_BITS,
    HOLD_ROOM,
    LAST_BIT_TO_NEXT_TOKEN,
    MODE_SHIFT,
    PED_STALE,
    PHASE_NAMES,
    REG,
    SOFT_RESET,
    SRESET_BUNCHES,
    TOKEN_BUNCHES,
    TOKEN_TO_FIRST_BIT,
    TRUNCATED,
    WORD_BITS,
    column_cycles,
    hold_words,
    i2c_read_span,
    i2c_write_span,
    i2c_write_stop,
    run_model,
    write_outputs,
)

PULSE_OFFSET = 20.0
PULSE_WIDTH = 40.0
FE_SETTLE = 10
ADC_SETTLE = 6
CASES = {}

# Bunches from a STOP to the next START of the testbench's master
I2C_BUS_FREE_BUNCHES = 26


def case(seed):
    def register(function):
        CASES[function.__name__.removeprefix("case_")] = (function, seed)
        return function

    return register


def stored_value(amplitude):
    """Value 9.2 LSB above a multiple of 16 with delay 0.2, so the code is exact at 8 to 12 bits."""
    amplitude = max(0, min(4095 - 32, int(amplitude)))
    return 16 * (amplitude // 16) + 9.2, 0.2


# Samples of the gain selection cases: above OVERFLOW a comparator never fires, and no sample lies
# between IN_RANGE and OVERFLOW, where the timeout is not decided
OVERFLOW = 4200.0
IN_RANGE = 4000.0
STUCK = -1.0

# Least distance in LSB between a random high-gain sample and SWITCH, so that only the samples
# placed on purpose lie next to it
SWITCH_MARGIN = 8


def exact_sample(value, resolution=12):
    """Stored value and delay that give the code of this sample exactly, or a sample that never fires."""
    if value < 0:
        return STUCK, 0.5
    if value >= OVERFLOW:
        return value, 0.5
    if value > IN_RANGE:
        raise ValueError(f"sample {value:.1f} between the range and the overflow")
    return exact_value(int(value) >> (12 - resolution), resolution)


class FrontEnd:
    """Pedestal per channel and gain, and gain ratio per channel, of one chip's front end.

    A charge is given in high-gain LSB above the pedestal: the high-gain sample is the high-gain
    pedestal plus the charge, the low-gain sample the low-gain pedestal plus the charge divided by
    the channel's gain ratio.
    """

    def __init__(self, rng):
        self.rng = rng
        self.pedestal = [[rng.uniform(60.0, 140.0) for _channel in range(CHANNELS)],
                         [rng.uniform(180.0, 320.0) for _channel in range(CHANNELS)]]
        self.ratio = [rng.uniform(10.0, 16.0) for _channel in range(CHANNELS)]

    def samples(self, channel, charge):
        """High-gain and low-gain samples of a charge."""
        return self.pedestal[1][channel] + charge, self.pedestal[0][channel] + charge / self.ratio[channel]

    def charge(self, channel, kind, switch):
        """A charge whose AUTO pick at this SWITCH is of the given kind.

        high and low are picked by the high-gain code, overflow is a high-gain sample that never
        fires with the low gain in range, and both is an overflow of both gains.
        """
        high_pedestal, low_pedestal = self.pedestal[1][channel], self.pedestal[0][channel]
        ratio = self.ratio[channel]
        if kind == "high":
            return self.rng.uniform(20.0, max(21.0, switch - high_pedestal - SWITCH_MARGIN))
        if kind == "low":
            return self.rng.uniform(switch - high_pedestal + SWITCH_MARGIN, IN_RANGE - 100.0 - high_pedestal)
        if kind == "overflow":
            return self.rng.uniform(OVERFLOW + 100.0 - high_pedestal, ratio * (IN_RANGE - 100.0 - low_pedestal))
        if kind == "both":
            return ratio * (OVERFLOW + 300.0 - low_pedestal)
        raise ValueError(f"unknown charge kind {kind}")

    def describe(self, chip):
        """Header lines that give the front end of one chip."""
        return [f"chip {chip} {name}: " + " ".join(f"{value:.1f}" for value in values)
                for name, values in (("low-gain pedestals", self.pedestal[0]),
                                     ("high-gain pedestals", self.pedestal[1]), ("gain ratios", self.ratio))]


class TrainScenario:
    def __init__(self, name, seed):
        self.writer = StimWriter(f"train case {name}", f"dv/model/gen_train_cases.py --case {name}")
        self.rng = random.Random(seed)
        self.cursor = 20
        self.last_pulse = set()
        self.expect = {}
        self.front_ends = []
        self.switch = [REG["GAIN_CTRL"][3] >> 4] * CHIPS

    def add(self, bunch, text):
        self.writer.add(bunch, text)

    def prologue(self, dual_time=None):
        """Chips, gains and stored defaults; with dual_time, two samples per cell from each chip's front end."""
        self.add(0, "build train")
        self.add(0, "mode exact")
        self.add(0, f"chips {CHIPS}")
        for chip in range(CHIPS):
            self.add(0, f"chipid {chip} {0x31 + chip:02x}")
            self.add(0, f"gain {chip} 0")
            if dual_time is None:
                for channel in range(CHANNELS):
                    self.amdef(0, chip, channel, 300 + 60 * channel + 20 * chip, 500 + 50 * channel)
                continue

            self.front_ends.append(FrontEnd(self.rng))
            for line in self.front_ends[chip].describe(chip):
                self.writer.comment(line)
            self.dual_defaults(0, chip, dual_time)
        self.add(0, "acq 0")
        self.add(0, "conv 1")

    def dual_defaults(self, bunch, chip, time, resolution=12):
        """Pedestal-level samples of both gains for every channel without a hit."""
        for channel in range(CHANNELS):
            value = time(channel) if callable(time) else time
            self.amdual(bunch, chip, channel, *self.front_ends[chip].samples(channel, 0.0), value, default=True,
                        resolution=resolution)

    def cell(self, charge, time):
        values = []
        for amplitude in (charge, time):
            values.extend(amplitude if isinstance(amplitude, tuple) else stored_value(amplitude))
        return " ".join(number(value) for value in values)

    def amdef(self, bunch, chip, channel, charge, time):
        self.add(bunch, f"amdef {chip} {channel} {self.cell(charge, time)}")

    def amem(self, bunch, chip, channel, charge, time):
        self.add(bunch, f"amem {chip} {channel} {self.cell(charge, time)}")

    def amdual(self, bunch, chip, channel, high, low, time, default=False, resolution=12):
        """Both gains' samples and the time of one cell, each written so that its code is exact."""
        values = []
        for sample in (high, low, time):
            values.extend(sample if isinstance(sample, tuple) else exact_sample(sample, resolution))
        key = "amdualdef" if default else "amdual"
        self.add(bunch, f"{key} {chip} {channel} {' '.join(number(value) for value in values)}")

    def gain_ctrl(self, chip, mode, switch, at=None):
        """GAIN_CTRL write of one chip."""
        self.switch[chip] = switch
        return self.write(chip, "GAIN_CTRL", (switch << 4) | mode, at=at)

    # Register access over the shared bus, one transaction at a time

    def write(self, chip, register, value, nbytes=None, at=None):
        address = REG[register][0] if isinstance(register, str) else register
        nbytes = nbytes or REG[register][1]
        start = self.cursor if at is None else at
        span = i2c_write_span(nbytes)
        self.add(start, f"wr {chip} {address:02x} {nbytes} {value:0{2 * nbytes}x} {span}")
        self.cursor = max(self.cursor, start + span + 10)
        return start + span

    def read(self, chip, register, nbytes=None, at=None):
        address = REG[register][0] if isinstance(register, str) else register
        nbytes = nbytes or REG[register][1]
        start = self.cursor if at is None else at
        span = i2c_read_span(nbytes)
        self.add(start, f"rd {chip} {address:02x} {nbytes} {span}")
        self.cursor = max(self.cursor, start + span + 10)
        return start + span

    def soft_reset(self, chip, kind, at):
        """SOFT_RESET write of one domain; returns the first bunch after its handshake at the latest."""
        self.write(chip, "SOFT_RESET", 1 if kind == "bunch" else 2, at=at)
        return at + i2c_write_stop(1) + SRESET_BUNCHES + 1

    def indirect_write(self, chip, index, data):
        # Address, data and command in one transaction: IND_CMD acts after the STOP
        return self.write(chip, REG["IND_ADDR"][0], index | (data << 16) | (2 << 80), nbytes=11)

    # Hits

    def hit(self, bunch, chip, channels, charges=None, times=None):
        for index, channel in enumerate(channels):
            self.hit_pulse(bunch, chip, channel)
            charge = charges[index] if charges else self.rng.randint(400, 3600)
            time = times[index] if times else self.rng.randint(100, 3000)
            self.amem(bunch, chip, channel, charge, time)

    def random_hits(self, chip, first, last, count, spacing=3, channels=(1, 4)):
        """Hits in count bunches between first and last, at least spacing bunches apart."""
        bunches = set()
        while len(bunches) < count:
            bunch = self.rng.randint(first, last)
            if all(abs(bunch - other) >= spacing for other in bunches):
                bunches.add(bunch)
        for bunch in sorted(bunches):
            self.hit(bunch, chip, self.rng.sample(range(CHANNELS), self.rng.randint(*channels)))
        return sorted(bunches)

    # DAQ handshake

    def acquisition(self, start, length):
        """Start-acquisition high from start for length bunches; hits go between the returned bounds."""
        self.add(start, "acq 1")
        self.add(start + length, "acq 0")
        self.cursor = max(self.cursor, start + length + 10)
        return start + FE_SETTLE + 4, start + length - 4

    def conversion(self, bunch, columns=16, resolution=12):
        """Fall of start-conversion, and a wait for the end of conversion in every chip."""
        self.add(bunch, "conv 0")
        self.add(bunch + 4, "conv 1")
        bound = ADC_SETTLE + 4 + columns * column_cycles(resolution) // 77
        self.add(bunch + ADC_SETTLE + 3, "wait conv")
        self.cursor = max(self.cursor, bunch + ADC_SETTLE + 10)
        return bunch + ADC_SETTLE + 10, bound

    def readout(self, bunch, hold=None):
        """Token into the first chip; with hold the stimulus waits for that chip to take the token."""
        self.add(bunch, "token")
        if hold is None:
            self.add(bunch + 1, "wait readout")
            self.cursor = max(self.cursor, bunch + 2 + TOKEN_BUNCHES)
            return bunch + 2 + TOKEN_BUNCHES
        self.add(bunch + 1, f"wait token {hold}")
        return bunch + 2

    def wait_readout(self, bunch):
        self.add(bunch, "wait readout")
        self.cursor = max(self.cursor, bunch + 1 + TOKEN_BUNCHES)
        return bunch + 1 + TOKEN_BUNCHES

    def train(self, start, length, hits, spacing=3, channels=(1, 4)):
        """One train with hits per chip (a count or a list of bunches offset from the first usable bunch)."""
        first, last = self.acquisition(start, length)
        for chip, count in enumerate(hits):
            if isinstance(count, int):
                if count:
                    self.random_hits(chip, first, last, count, spacing, channels)
            else:
                for bunch in count:
                    self.hit(first + bunch, chip, self.rng.sample(range(CHANNELS), self.rng.randint(*channels)))
        bunch, _bound = self.conversion(start + length + 12)
        return self.readout(bunch)

    def dual_hit(self, bunch, chip, channels, kinds, time=None, resolution=12):
        """Hits whose charges give each kind of AUTO pick at the chip's SWITCH."""
        front_end = self.front_ends[chip]
        for channel, kind in zip(channels, kinds):
            self.hit_pulse(bunch, chip, channel)
            charge = front_end.charge(channel, kind, self.switch[chip])
            self.amdual(bunch, chip, channel, *front_end.samples(channel, charge),
                        self.rng.randint(100, 3000) if time is None else time, resolution=resolution)

    def switch_hit(self, bunch, chip, channel, offset, resolution=12):
        """A hit whose high-gain code lies offset LSB from SWITCH, with the low gain of the same charge."""
        front_end = self.front_ends[chip]
        step = 1 << (12 - resolution)
        code = self.switch[chip] // step + offset
        charge = code * step - front_end.pedestal[1][channel]
        self.hit_pulse(bunch, chip, channel)
        self.amdual(bunch, chip, channel, exact_value(code, resolution), front_end.samples(channel, charge)[1],
                    self.rng.randint(100, 3000), resolution=resolution)

    def random_dual_hits(self, chip, first, last, count, kinds=("high", "low", "overflow"), spacing=3,
                         channels=(2, 5), resolution=12):
        """Hits in count bunches, each with charges of random kinds and one high-gain overflow at least."""
        bunches = set()
        while len(bunches) < count:
            bunch = self.rng.randint(first, last)
            if all(abs(bunch - other) >= spacing for other in bunches):
                bunches.add(bunch)
        for bunch in sorted(bunches):
            hit = self.rng.sample(range(CHANNELS), self.rng.randint(*channels))
            picked = ["overflow"] + [self.rng.choice(kinds) for _channel in hit[1:]]
            self.dual_hit(bunch, chip, hit, picked, resolution=resolution)
        return sorted(bunches)

    def hit_pulse(self, bunch, chip, channel):
        for neighbour in (bunch - 1, bunch + 1):
            if (chip, channel, neighbour) in self.last_pulse:
                raise ValueError(f"chip {chip} channel {channel} pulsed in adjacent bunches")
        self.last_pulse.add((chip, channel, bunch))
        self.add(bunch, f"disc {chip} {channel} {number(PULSE_OFFSET)} {number(PULSE_WIDTH)}")

    def counters(self, chip, at=None):
        stop = self.read(chip, "CNT_BLIND", 16, at=at)
        return self.read(chip, "CNT_DROPPED_HITS", 2, at=stop + 10)

    def end(self, drain=200000):
        self.add(self.cursor + 20, f"end {drain}")


# Cases


@case(seed=1)
def case_train_smoke(scenario):
    scenario.prologue()
    bunch = scenario.train(40, 300, [2, 3, 1, 2])

    # Hits in BCID 1 and 2 and in the three bunches from the fall of start-acquisition: the
    # columns of BCID 2 and of the first two bunches after acquisition are captured
    start = bunch + 20
    fall = start + 250
    for offset, channel in ((FE_SETTLE + 1, 30), (FE_SETTLE + 2, 31), (250, 32), (251, 33), (252, 34)):
        scenario.hit(start + offset, 0, [channel])
    bunch = scenario.train(start, 250, [1, 0, 2, 3])
    scenario.cursor = bunch + 20
    scenario.read(0, "EVENT_COUNT", 3)
    scenario.read(3, "CHIP_ID", 2)
    scenario.end()
    return {"records": 8, "readouts": 2}


@case(seed=2)
def case_train_full(scenario):
    """Every chip fills its 16 columns at 12 bits, every comparator near full scale."""
    scenario.prologue()
    for chip in range(CHIPS):
        for channel in range(CHANNELS):
            scenario.amdef(0, chip, channel, (4093.2, 0.2), (4093.2, 0.2))
    first, last = scenario.acquisition(40, 200)
    for chip in range(CHIPS):
        for index in range(16):
            scenario.hit(first + 3 * index + chip % 2, chip, scenario.rng.sample(range(CHANNELS), 5))
    bunch, _bound = scenario.conversion(260)
    scenario.readout(bunch)
    scenario.cursor = bunch + 20
    scenario.counters(0)
    scenario.end(400000)
    return {"records": 4, "readouts": 1, "columns": 64}


@case(seed=17)
def case_train_long(scenario):
    """A 1 ms train of 5,000 bunches: columns on both sides of the BCID wrap keep their order."""
    scenario.prologue()
    bunch = scenario.train(40, 5000, [[100, 2000, 4040, 4077, 4086, 4090, 4200, 4900], 5, 3, 0])
    scenario.cursor = bunch + 20
    scenario.end()
    return {"records": 4, "readouts": 1}


@case(seed=3)
def case_train_saturation(scenario):
    """Depth 4 in chips 1 and 2: saturation mid-train, blind and dropped hits, a veto on a new hit."""
    scenario.prologue()
    scenario.write(1, "DEPTH", 4)
    scenario.write(2, "DEPTH", 4)
    start = scenario.cursor + 20
    first, last = scenario.acquisition(start, 200)
    for chip in (1, 2):
        bunch = first
        for index in range(10):
            scenario.hit(bunch, chip, [index, index + 20])
            if index == 1 and chip == 1:
                # The veto of the next bunch cancels this column and keeps the new hit
                scenario.hit(bunch + 1, chip, [30])
                scenario.add(bunch + 1, f"veto {chip}")
            bunch += 2 if index < 5 else 3
    scenario.random_hits(0, first, last, 2)
    scenario.random_hits(3, first, last, 1)
    bunch, _bound = scenario.conversion(start + 212)
    bunch = scenario.readout(bunch)
    scenario.cursor = bunch + 20
    scenario.counters(1)
    scenario.counters(2)
    scenario.end()
    return {"records": 4, "saturated": [1, 2]}


@case(seed=4)
def case_train_cmp_faults(scenario):
    """Comparator timeouts and stuck comparators, a masked channel that would time out, and pedestal entries of
    another resolution, in two trains at 12 and 10 bits with the column counters read back."""
    scenario.prologue()

    # Chip 0 only suppresses, channel 5 always, with an entry measured at 10 bits; chip 3 only subtracts,
    # channel 7 with an entry measured at 12 bits, and holds an 8-bit entry for a gain it does not subtract
    scenario.indirect_write(0, 5, ped_entry(ped=16 * 50, thr=16 * 4000, res_tag=2))
    scenario.indirect_write(3, 7, ped_entry(ped=16 * 50, res_tag=4))
    scenario.indirect_write(3, CHANNELS + 6, ped_entry(ped=16 * 50, res_tag=0))
    scenario.write(0, "PED_CTRL", 0b0100)
    scenario.write(3, "PED_CTRL", 0b0001)
    scenario.write(1, "CH_MASK", 1 << 20, nbytes=3)

    # Train at 12 bits: two faulty columns in chip 1 beside a clean one, two in chip 2
    start = scenario.cursor + 20
    first, last = scenario.acquisition(start, 200)
    scenario.hit(first + 10, 1, [3, 4, 5])
    scenario.amem(first + 10, 1, 3, (4200.0, 0.3), 700)
    scenario.amem(first + 10, 1, 4, (-1.0, 0.3), 900)
    scenario.amem(first + 10, 1, 7, 1200, (5000.0, 0.5))
    scenario.amem(first + 10, 1, 8, 1300, (-1.0, 0.5))
    scenario.hit(first + 30, 1, [6])
    scenario.amem(first + 30, 1, 20, (4200.0, 0.3), (4200.0, 0.3))
    scenario.hit(first + 50, 1, [9])
    scenario.hit(first + 40, 2, [10])
    scenario.amem(first + 40, 2, 10, (4200.0, 0.3), (-1.0, 0.5))
    scenario.hit(first + 80, 2, [12])
    scenario.amem(first + 80, 2, 11, 1500, (-1.0, 0.5))
    scenario.random_hits(0, first, last, 2)
    scenario.random_hits(3, first, last, 1)
    bunch, _bound = scenario.conversion(start + 212)
    bunch = scenario.readout(bunch)
    scenario.cursor = bunch + 20
    for chip in range(CHIPS):
        scenario.read(chip, "CNT_CONV_TIMEOUT", 4)
        scenario.read(chip, "CNT_PED_STALE", 2)

    # Train at 10 bits: chip 0's entry now matches and chip 3's does not; chip 2 starts from cleared counters
    scenario.write(0, "RESOLUTION", 10)
    scenario.write(3, "RESOLUTION", 10)
    scenario.write(2, "CNT_CONV_TIMEOUT", 0, nbytes=4)
    start = scenario.cursor + 20
    first, last = scenario.acquisition(start, 200)
    scenario.hit(first + 20, 2, [14])
    scenario.amem(first + 20, 2, 14, 800, (4200.0, 0.3))
    for chip in (0, 1, 3):
        scenario.random_hits(chip, first, last, 1)
    bunch, _bound = scenario.conversion(start + 212, resolution=10)
    bunch = scenario.readout(bunch)
    scenario.cursor = bunch + 20
    for chip in (0, 2, 3):
        scenario.read(chip, "CNT_CONV_TIMEOUT", 4)
        scenario.read(chip, "CNT_PED_STALE", 2)
    scenario.end()
    return {"records": 8, "conv_fault": {0: [1, 2], 1: [2]}, "ped_stale": {0: [0], 1: [3]},
            "counters": {(1, "CNT_CONV_TIMEOUT"): 1, (1, "CNT_CONV_STUCK"): 1, (2, "CNT_CONV_TIMEOUT"): 1,
                         (2, "CNT_CONV_STUCK"): 0, (0, "CNT_PED_STALE"): 2, (3, "CNT_PED_STALE"): 1}}


@case(seed=5)
def case_train_resolution(scenario):
    """12 bits, then 8 bits in every chip, then 10 bits in chip 2 only."""
    scenario.prologue()
    bunch = scenario.train(40, 200, [1, 1, 1, 1])
    scenario.cursor = bunch + 20
    for chip in range(CHIPS):
        scenario.write(chip, "RESOLUTION", 8)
    bunch = scenario.train(scenario.cursor + 20, 200, [2, 1, 1, 2])
    scenario.cursor = bunch + 20
    scenario.write(2, "RESOLUTION", 10)
    scenario.train(scenario.cursor + 20, 200, [1, 1, 2, 1])
    scenario.end()
    return {"records": 12}


@case(seed=6)
def case_train_suppression(scenario):
    """Chip 2 suppresses both gains with thresholds per gain, and subtracts the low gain pedestal."""
    scenario.prologue()
    thresholds = {(0, 5): 1000, (1, 5): 2000, (0, 6): 1500, (1, 6): 500}
    for (gain, channel), threshold in thresholds.items():
        scenario.indirect_write(2, gain * CHANNELS + channel, ped_entry(ped=16 * 100, thr=16 * threshold))
    scenario.write(2, "PED_CTRL", 0b1101)
    start = scenario.cursor + 20
    first, last = scenario.acquisition(start, 200)
    # Channel 5 at low gain kept, channel 6 at low gain dropped; both flip with the gain bits
    scenario.hit(first + 10, 2, [5, 6], charges=[1300, 1200])
    scenario.add(first + 60, "gain 2 60")
    scenario.hit(first + 70, 2, [5, 6], charges=[1300, 1200])
    scenario.add(first + 120, "gain 2 0")
    scenario.hit(first + 40, 0, [5, 6], charges=[1300, 1200])
    bunch, _bound = scenario.conversion(start + 212)
    scenario.readout(bunch)
    scenario.end()
    return {"records": 4}


@case(seed=7)
def case_train_hold_limit(scenario):
    """A hold limit of 2,000 bunch clocks cuts the three-column record of chip 1, which keeps its fault flag."""
    scenario.prologue()
    scenario.amdef(0, 1, 35, (4200.0, 0.3), 700)
    scenario.write(1, "HOLD_LIMIT", 2000)
    bunch = scenario.train(scenario.cursor + 20, 200, [1, 3, 1, 0])
    scenario.cursor = bunch + 20
    scenario.read(1, "CNT_TRUNCATED", 2)
    scenario.end()
    return {"records": 4, "cut": [1], "conv_fault": {0: [1]}}


@case(seed=8)
def case_train_wrong_phase(scenario):
    """Handshake edges in the wrong phase, and a token while the first chip holds it."""
    scenario.prologue()
    first, last = scenario.acquisition(40, 200)
    scenario.random_hits(0, first, last, 2)
    scenario.random_hits(2, first, last, 1)
    # Start-conversion falls while start-acquisition is high: ignored
    scenario.add(100, "conv 0")
    scenario.add(104, "conv 1")
    bunch, _bound = scenario.conversion(260)
    # A rise and a fall of start-acquisition during conversion and while converted
    scenario.add(bunch + 20, "acq 1")
    scenario.add(bunch + 30, "acq 0")
    scenario.add(bunch + 40, "conv 0")
    scenario.add(bunch + 44, "conv 1")
    bunch = scenario.readout(bunch + 60, hold=0)
    scenario.add(bunch + 200, "token")
    scenario.wait_readout(bunch + 400)
    scenario.cursor = bunch + 420
    scenario.read(0, "CNT_WRONG_PHASE", 2)
    scenario.read(3, "CNT_WRONG_PHASE", 2)
    scenario.end()
    return {"records": 4}


@case(seed=9)
def case_train_no_map(scenario):
    """A token before any train, a train, a token for maps already read out, and a token in CONVERSION."""
    scenario.prologue()
    bunch = scenario.readout(40)
    bunch = scenario.train(bunch + 20, 200, [1, 2, 0, 1])
    bunch = scenario.readout(bunch + 20)
    scenario.cursor = bunch + 20
    scenario.read(1, "EVENT_COUNT", 3)

    # The token passes every chip while its conversion waits for ADC_SETTLE; the maps follow at the
    # next token
    settle = 400
    for chip in range(CHIPS):
        scenario.write(chip, "ADC_SETTLE", settle)
    start = scenario.cursor + 20
    first, last = scenario.acquisition(start, 200)
    for chip in range(CHIPS):
        scenario.random_hits(chip, first, last, 1)
    fall = start + 212
    scenario.add(fall, "conv 0")
    scenario.add(fall + 4, "conv 1")
    scenario.add(fall + 10, "token")
    scenario.add(fall + settle + 3, "wait conv")
    scenario.readout(fall + settle + 20)
    scenario.end()
    return {"records": 20}


@case(seed=40)
def case_train_drop_token(scenario):
    """A token as soon as the chain is free, passed while chip 3 still drops the rest of a map cut after its
    header, then a train that each chip must convert and read out whole."""
    scenario.prologue()
    scenario.write(0, "RESOLUTION", 8)
    scenario.write(0, "HOLD_LIMIT", 532)
    scenario.write(3, "HOLD_LIMIT", 50)

    # Cut chip 0's record after 30 of its 584 map words and chip 3's after its header
    bunch = scenario.train(scenario.cursor + 20, 200, [8, 0, 0, 8])

    # Pass the next token as soon as the chain is free, while chip 3 still drops the rest of its map
    bunch = scenario.readout(bunch)

    # Convert three columns in each and read them at the default hold limit
    scenario.cursor = bunch + 20
    scenario.write(0, "HOLD_LIMIT", REG["HOLD_LIMIT"][3])
    scenario.write(3, "HOLD_LIMIT", REG["HOLD_LIMIT"][3])
    bunch = scenario.train(scenario.cursor + 20, 200, [3, 0, 0, 3])
    scenario.cursor = bunch + 20
    scenario.end()
    return {"records": 12, "readouts": 3, "columns": 22, "cut": [0, 3], "drop_chains": {0: 0, 3: 1},
            "whole": {0: [2], 3: [2]}}


@case(seed=42)
def case_train_drop_map(scenario):
    """Trains in which chip 3 has no filled column, converted while chip 3 still drops the rest of a cut map and
    read by a token three bunch clocks after the fall of every o_chip_sat. Each starts two bunch clocks after the
    end of the readout that cut the map, at RESOLUTION 8, FE_SETTLE 2 and ADC_SETTLE 0 to 2 in chip 3, with one
    column in each of chips 0 to 2. The cut maps hold 5, 12, 7 and 4 columns and lose all but 78, 44, 18 and 10
    map words."""
    scenario.prologue()
    chain = DropChain(scenario)
    rounds = [(5, 78, 0, 1), (12, 44, 1, 0), (7, 18, 2, 0), (4, 10, 0, 1)]
    for chip in range(CHIPS):
        scenario.write(chip, "RESOLUTION", 8)
        scenario.write(chip, "FE_SETTLE", 2, nbytes=2)
    chain.settle = [REG["ADC_SETTLE"][3]] * 3 + [0]

    # Each round: the cut train, and as soon as the DAQ allows a train converted while chip 3 drops
    held = []
    whole = []
    for columns, sent, settle, others in rounds:
        chain.configure(3, settle, hold_limit_for(sent))
        fall = chain.train(scenario.cursor + 20, [0, 0, 0, columns]) + 4
        wait = chain.convert(fall, [0, 0, 0, columns])
        records, end = chain.token(wait + 2)
        scenario.writer.comment(f"{drop_note(records)}, then a train with {others} column in chips 0 to 2 and "
                                f"ADC_SETTLE {settle} in chip 3")
        fall = held_train(chain, end + 2, [others] * 3 + [0])
        wait = chain.convert(fall, [others] * 3 + [0])
        _records, end = chain.token(wait + 2)
        held.append(chain.records[3] - 1)
        if others:
            whole.append(chain.records[3] - 1)
        scenario.cursor = end + 20
    scenario.read(3, "CNT_TRUNCATED", 2)
    scenario.end()
    intent = chain.intent()
    intent.update({"drop_waits": {0: [], 1: [], 2: [], 3: held}, "maps": {3: held},
                   "whole": {chip: whole for chip in range(3)},
                   "counters": {(3, "CNT_TRUNCATED"): len(rounds)}})
    return intent


def hold_limit_for(words):
    """A HOLD_LIMIT that lets this many map words through, halfway between the limits that do."""
    return HOLD_ROOM + TOKEN_TO_FIRST_BIT + HEADER_BITS + WORD_BITS * (words - 1) + WORD_BITS // 2


def held_train(chain, rise, columns, first=4):
    """The shortest train that the DAQ can start at this bunch, with hits every third bunch from `first` bunches
    after the rise (FE_SETTLE 2 by default); returns the fall of start-conversion."""
    scenario = chain.scenario
    scenario.add(rise, "acq 1")
    last = rise + 2
    for chip, count in enumerate(columns):
        for index in range(count):
            channels = chain.rng.sample(range(CHANNELS), chain.rng.randint(1, 3))
            charges = [chain.rng.randint(*LOW_VALUES) for _channel in channels]
            scenario.hit(rise + first + 3 * index, chip, channels, charges, charges)
            last = max(last, rise + first + 3 * index)

    # The last hit may fall in the second bunch after acquisition, and conversion starts once it is decided
    scenario.add(max(rise + 3, last - 1), "acq 0")
    scenario.cursor = max(scenario.cursor, last + 4)
    return max(rise + 5, last + 3)


def sreset_case(scenario, value):
    scenario.prologue()
    # Chip 2 is reset while chip 0 holds the token: its map is lost
    first, last = scenario.acquisition(40, 200)
    for chip, count in enumerate((3, 2, 2, 1)):
        scenario.random_hits(chip, first, last, count)
    bunch, _bound = scenario.conversion(260)
    bunch = scenario.readout(bunch, hold=0)
    stop = scenario.write(2, "SOFT_RESET", value, at=bunch + 40)
    bunch = scenario.wait_readout(stop + 200)

    # Chip 1 is reset while it holds the token: its record is closed and keeps the fault flag of a
    # comparator that never fires from this train on
    scenario.cursor = bunch + 20
    bunch = scenario.train(bunch + 20, 200, [1, 3, 1, 1])
    scenario.amdef(bunch + 20, 1, 35, (4200.0, 0.3), 700)
    first, last = scenario.acquisition(bunch + 20, 200)
    for chip, count in enumerate((1, 3, 2, 1)):
        scenario.random_hits(chip, first, last, count)
    bunch, _bound = scenario.conversion(bunch + 232)
    bunch = scenario.readout(bunch, hold=1)
    stop = scenario.write(1, "SOFT_RESET", value, at=bunch + 40)
    bunch = scenario.wait_readout(stop + 200)

    # The next train of both chips carries the soft-reset bit; only chip 2 sent a no-map record
    scenario.cursor = bunch + 20
    bunch = scenario.train(bunch + 20, 200, [1, 1, 1, 1])
    scenario.cursor = bunch + 20
    scenario.read(1, "CNT_TRUNCATED", 6)
    scenario.read(1, "CNT_CONV_TIMEOUT", 2)
    scenario.read(2, "CNT_SRESET_LOST", 2)
    scenario.end()
    return {"records": 16, "conv_fault": {2: [1], 3: [1]},
            "counters": {(1, "CNT_SRESET_LOST"): 0, (2, "CNT_SRESET_LOST"): 1, (1, "CNT_CONV_TIMEOUT"): 4}}


@case(seed=10)
def case_train_sreset_bunch(scenario):
    return sreset_case(scenario, 1)


@case(seed=11)
def case_train_sreset_core(scenario):
    return sreset_case(scenario, 2)


@case(seed=12)
def case_train_first_access(scenario):
    """Start-acquisition, a hit and an I2C START in the first bunch clock after the reset."""
    scenario.prologue()
    scenario.add(0, "acq 1")
    scenario.add(0, "disc 0 3 20 40")
    scenario.read(0, "CHIP_ID", 2, at=0)
    scenario.add(200, "acq 0")
    scenario.hit(40, 1, [7, 8])

    # o_busy rises for a hit in BCID 0 and for a vetoed hit, but not for the captured bunch after
    # acquisition
    acquired = 2 + FE_SETTLE
    scenario.hit(acquired, 2, [11])
    scenario.hit(acquired + 30, 3, [12])
    scenario.add(acquired + 31, "veto 3")
    scenario.hit(201, 0, [13])
    bunch, _bound = scenario.conversion(scenario.cursor + 10)
    bunch = scenario.readout(bunch)
    scenario.cursor = bunch + 20
    scenario.end()
    return {"records": 4}


@case(seed=15)
def case_train_sreset_acq(scenario):
    """Soft resets in IDLE and during acquisition, each followed by an access in the first bunch after it."""
    scenario.prologue()

    # A bunch soft reset of chip 0 in IDLE; start-acquisition rises in the first bunch after it
    first = scenario.soft_reset(0, "bunch", at=40)
    rise = first
    scenario.add(rise, "acq 1")
    usable = rise + FE_SETTLE + 2

    # A bunch soft reset of chip 1 in acquisition loses its columns, and the next I2C START is the
    # first the bus allows
    write = first - SRESET_BUNCHES - 1 + I2C_BUS_FREE_BUNCHES
    scenario.hit(usable + 20, 1, [2, 3])
    scenario.hit(usable + 60, 2, [4])
    scenario.hit(usable + 100, 0, [5])
    first = scenario.soft_reset(1, "bunch", at=write)
    scenario.hit(first, 1, [6])
    scenario.hit(first + 40, 1, [7, 8])

    # A core soft reset of chip 2 in acquisition keeps its columns; start-acquisition falls in the
    # first bunch after it, which chip 2 still captures
    write = first - SRESET_BUNCHES - 1 + I2C_BUS_FREE_BUNCHES
    first = scenario.soft_reset(2, "core", at=write)
    scenario.hit(first - 60, 3, [9])
    scenario.hit(first, 2, [10])
    scenario.add(first, "acq 0")
    bunch, _bound = scenario.conversion(first + 12)
    bunch = scenario.readout(bunch)
    scenario.cursor = bunch + 20
    scenario.read(1, "CNT_BLIND", 2)
    scenario.end()
    return {"records": 4, "columns": 6, "soft_reset": [0, 1, 2]}


@case(seed=16)
def case_train_sreset_conv(scenario):
    """Soft resets during conversion: chip 2 converting, chip 1 waiting for ADC_SETTLE."""
    scenario.prologue()
    # A comparator of chip 1 never fires, so a conversion that never starts must count nothing
    scenario.amdef(0, 1, 35, (4200.0, 0.3), 700)
    scenario.write(1, "ADC_SETTLE", 2500)
    start = scenario.cursor + 20
    length = 1400
    scenario.add(start, "acq 1")
    scenario.add(start + length, "acq 0")
    first = start + FE_SETTLE + 4
    for chip, count in enumerate((2, 3, 4, 1)):
        scenario.random_hits(chip, first, first + 300, count)
    fall = start + length + 12
    scenario.add(fall, "conv 0")
    scenario.add(fall + 4, "conv 1")

    # Core soft reset of chip 2 inside its four 12-bit columns, then a bunch soft reset of chip 1
    scenario.soft_reset(2, "core", at=fall + 200 - i2c_write_stop(1))
    scenario.soft_reset(1, "bunch", at=scenario.cursor)
    done = fall + 2500 - 400
    scenario.add(done, "wait conv")

    # Both chips stay in CONVERTED without a map, and both tokens give no-map records with the
    # soft-reset bit
    scenario.cursor = done + 10
    stop = scenario.read(2, "STATUS", 1)
    bunch = scenario.readout(stop + 10)
    bunch = scenario.readout(bunch + 20)
    scenario.cursor = bunch + 20
    scenario.write(1, "ADC_SETTLE", ADC_SETTLE)
    bunch = scenario.train(scenario.cursor + 20, 200, [1, 1, 1, 1])
    scenario.cursor = bunch + 20
    scenario.read(1, "CNT_SRESET_LOST", 2)
    scenario.read(2, "CNT_SRESET_LOST", 2)
    scenario.read(1, "CNT_CONV_TIMEOUT", 2)
    scenario.end()
    return {"records": 12, "soft_reset": [1, 2], "conv_fault": {2: [1]},
            "counters": {(1, "CNT_SRESET_LOST"): 2, (2, "CNT_SRESET_LOST"): 2, (1, "CNT_CONV_TIMEOUT"): 1}}


@case(seed=41)
def case_train_sreset_settle(scenario):
    """Core soft resets while the train waits for ADC_SETTLE free the lost train's columns, so FREE_COLUMNS reads
    DEPTH and the next train holds only its own columns."""
    scenario.prologue()

    # Set the ADC wait, longer in chip 3, whose reset comes third on the bus
    settle = {1: 2000, 2: 2000, 3: 3000}
    for chip, value in settle.items():
        scenario.write(chip, "ADC_SETTLE", value)

    # Commit nine columns in chips 1 to 3 at DEPTH 16, chip 2's last two in the bunches after acquisition
    start = scenario.cursor + 20
    length = i2c_write_stop(1) + 40
    fall = start + length
    first, last = scenario.acquisition(start, length)
    scenario.random_hits(0, first, last, 1)
    scenario.random_hits(1, first, last, 9)
    scenario.random_hits(2, first, last - 6, 7)
    scenario.hit(fall, 2, [5, 6])
    scenario.hit(fall + 1, 2, [7])
    scenario.random_hits(3, first, last, 9)
    conv = fall + 4
    scenario.add(conv, "conv 0")
    scenario.add(conv + 4, "conv 1")

    # Reset chip 2's core with its STOP in the bunch after the fall of start-conversion, two bunches after its
    # last column is decided
    after = scenario.soft_reset(2, "core", at=conv + 1 - i2c_write_stop(1))

    # Reset chip 1's core in mid-wait, then both domains of chip 3, each at the first START the bus allows
    after = scenario.soft_reset(1, "core", at=after - SRESET_BUNCHES - 1 + I2C_BUS_FREE_BUNCHES)
    write = after - SRESET_BUNCHES - 1 + I2C_BUS_FREE_BUNCHES
    scenario.write(3, "SOFT_RESET", 3, at=write)
    after = write + i2c_write_stop(1) + SRESET_BUNCHES + 1

    # Send the token and read FREE_COLUMNS of chip 1 together. The chain ends before the read, and no wait
    # line is given because the read would span it.
    bunch = after - SRESET_BUNCHES - 1 + I2C_BUS_FREE_BUNCHES
    scenario.add(bunch - 2, "wait conv")
    scenario.add(bunch, "token")
    scenario.read(1, "FREE_COLUMNS", 1, at=bunch)

    # Run a second train of one column per chip, converted after the longest wait
    first, last = scenario.acquisition(scenario.cursor + 20, 100)
    for chip in range(CHIPS):
        scenario.random_hits(chip, first, last, 1)
    conv = last + 16
    scenario.add(conv, "conv 0")
    scenario.add(conv + 4, "conv 1")
    scenario.add(conv + max(settle.values()) + 3, "wait conv")
    scenario.cursor = conv + max(settle.values()) + 10
    bunch = scenario.readout(scenario.cursor)
    scenario.cursor = bunch + 20
    scenario.end()
    return {"records": 8, "readouts": 2, "columns": 5,
            "soft_reset_records": {0: [], 1: [0, 1], 2: [0, 1], 3: [0, 1]},
            "reads": {(1, "FREE_COLUMNS"): 16}}


@case(seed=18)
def case_train_status(scenario):
    """FREE_COLUMNS, AQ_LEVEL and TRAIN_PHASE read in every phase, with depth 8 in chip 1."""
    scenario.prologue()
    scenario.write(1, "DEPTH", 8)
    scenario.write(2, "ADC_SETTLE", 3500)

    # IDLE, with chip 1's new depth not yet in force
    scenario.read(1, "FREE_COLUMNS", 3)

    # ACQUISITION, chip 1 with three columns committed and two open
    start = scenario.cursor + 20
    length = 3000
    first, _last = scenario.acquisition(start, length)
    for offset in (10, 30, 50):
        scenario.hit(first + offset, 1, [offset // 10])
    for offset in (20, 60):
        scenario.hit(first + offset, 2, [offset // 10, 30])
    scenario.hit(first + 90, 2, [35])
    scenario.read(1, "FREE_COLUMNS", 3, at=first + 100)
    for index in range(8):
        scenario.hit(first + 2500 + 20 * index, 0, [index, index + 9])
    scenario.hit(first + 2700, 3, [17])

    # CONVERSION, chip 2 still waiting for ADC_SETTLE with three columns committed
    fall = start + length + 12
    scenario.add(fall, "conv 0")
    scenario.add(fall + 4, "conv 1")
    scenario.read(2, "FREE_COLUMNS", 3, at=fall + 20)
    scenario.add(fall + 3500 + 3, "wait conv")

    # CONVERTED, then READOUT while chip 0 sends its eight columns and DONE after the chain
    scenario.cursor = fall + 3500 + 10
    scenario.read(3, "FREE_COLUMNS", 3)
    bunch = scenario.readout(scenario.cursor + 10, hold=0)
    scenario.cursor = bunch + 10
    scenario.read(0, "FREE_COLUMNS", 3)
    scenario.read(1, "TRAIN_PHASE", 1)
    bunch = scenario.wait_readout(scenario.cursor + 10)
    scenario.cursor = bunch + 20
    scenario.read(0, "FREE_COLUMNS", 3)
    scenario.read(1, "FREE_COLUMNS", 3)

    # Chip 3 fills its memory at 12 bits near full scale and waits 400 bunches for the ADC; FREE_COLUMNS is
    # fetched before the conversion starts, AQ_LEVEL while the last columns wait to be streamed, and
    # TRAIN_PHASE while the conversion still runs
    scenario.write(2, "ADC_SETTLE", ADC_SETTLE)
    scenario.write(3, "ADC_SETTLE", 400)
    for channel in range(CHANNELS):
        scenario.amdef(scenario.cursor, 3, channel, (4093.2, 0.2), (4093.2, 0.2))
    start = scenario.cursor + 20
    fall = start + 1332
    first, _last = scenario.acquisition(start, 1320)
    for index in range(16):
        scenario.hit(first + 3 * index, 3, scenario.rng.sample(range(CHANNELS), 3))
    scenario.read(3, "FREE_COLUMNS", 3, at=start + 20)
    scenario.add(fall, "conv 0")
    scenario.add(fall + 4, "conv 1")
    scenario.add(fall + 1100, "wait conv")
    scenario.cursor = fall + 1110
    scenario.end()
    return {"records": 4, "columns": 15,
            "status": [(1, 16, 0, "IDLE"), (1, 3, 0, "ACQUISITION"), (2, 13, 0, "CONVERSION"), (3, 16, 0, "CONVERTED"),
                       (0, 16, 0, "READOUT"), (1, None, None, "CONVERTED"), (0, 16, 0, "DONE"), (1, 8, 0, "DONE"),
                       (3, 0, 1, "CONVERSION")]}


def sreset_flag_case(scenario, kind):
    """One domain's soft resets in IDLE, DONE and CONVERTED: the flag on the next train and the lost maps counted."""
    scenario.prologue()
    stop = scenario.soft_reset(0, kind, at=scenario.cursor)
    scenario.cursor = stop + 20
    bunch = scenario.train(scenario.cursor + 20, 200, [2, 1, 2, 1])

    # Chip 2 is reset once its map is read out
    scenario.cursor = bunch + 20
    scenario.soft_reset(2, kind, at=scenario.cursor)
    first, last = scenario.acquisition(scenario.cursor + 20, 200)
    for chip in range(CHIPS):
        scenario.random_hits(chip, first, last, 2)
    bunch, _bound = scenario.conversion(last + 16)

    # Chip 1 once and chip 3 twice in CONVERTED lose their maps, and every token gets a no-map record from them
    scenario.cursor = bunch + 20
    scenario.soft_reset(1, kind, at=scenario.cursor)
    scenario.soft_reset(3, kind, at=scenario.cursor)
    scenario.soft_reset(3, kind, at=scenario.cursor)
    bunch = scenario.readout(scenario.cursor + 20)
    bunch = scenario.readout(bunch + 20)
    scenario.cursor = bunch + 20
    bunch = scenario.train(scenario.cursor + 20, 200, [1, 1, 1, 1])
    scenario.cursor = bunch + 20
    for chip in range(CHIPS):
        scenario.read(chip, "CNT_SRESET_LOST", 2)
    scenario.end()
    return {"records": 16, "soft_reset": [0, 1, 2, 3],
            "counters": {(0, "CNT_SRESET_LOST"): 0, (1, "CNT_SRESET_LOST"): 2, (2, "CNT_SRESET_LOST"): 0,
                         (3, "CNT_SRESET_LOST"): 2},
            "soft_reset_records": {0: [0], 1: [1, 2, 3], 2: [1], 3: [1, 2, 3]}}


@case(seed=19)
def case_train_sreset_flag_bunch(scenario):
    return sreset_flag_case(scenario, "bunch")


@case(seed=20)
def case_train_sreset_flag_core(scenario):
    return sreset_flag_case(scenario, "core")


def indirect_read(scenario, chip, target, index):
    """Indirect read command, then IND_DATA and IND_STATUS."""
    scenario.write(chip, "IND_ADDR", (target << 12) | index)
    scenario.write(chip, "IND_CMD", 1)
    return scenario.read(chip, REG["IND_DATA"][0], 10)


@case(seed=21)
def case_train_stats_mask(scenario):
    """Statistics channel masks with bits above the 36 channels, read back through the indirect window."""
    scenario.prologue()
    masks = {0: (1 << 64) - 1, 1: ((1 << 64) - 1) & ~((1 << 36) - 1), 2: 0xA5A5_A5A5_A5A5_A5A5}
    for chip, mask in masks.items():
        scenario.write(chip, REG["IND_ADDR"][0], (2 << 12) | 1 | (mask << 16) | (2 << 80), nbytes=11)
        scenario.read(chip, REG["IND_DATA"][0], 8)
        indirect_read(scenario, chip, 2, 1)
    indirect_read(scenario, 3, 2, 2)

    # A train leaves the masks as they are
    bunch = scenario.train(scenario.cursor + 20, 200, [1, 1, 1, 1])
    scenario.cursor = bunch + 20
    indirect_read(scenario, 2, 2, 1)
    scenario.end()
    return {"records": 4, "ind_data": {0: [(1 << 64) - 1, (1 << 36) - 1], 1: [masks[1], 0],
                                       2: [masks[2], masks[2] & ((1 << 36) - 1), masks[2] & ((1 << 36) - 1)]}}


@case(seed=22)
def case_train_aq_level(scenario):
    """AQ_LEVEL fetched while the seventh of 16 full-scale columns converts, when the last COLUMN entry still waits."""
    scenario.prologue()
    for channel in range(CHANNELS):
        scenario.amdef(0, 0, channel, (4093.2, 0.2), (4093.2, 0.2))
    start = scenario.cursor + 20
    first, _last = scenario.acquisition(start, 1200)
    for index in range(16):
        scenario.hit(first + 3 * index, 0, scenario.rng.sample(range(CHANNELS), 3))
    for chip in range(1, CHIPS):
        scenario.hit(first + 10 * chip, chip, [chip])

    # The read's byte is fetched 1,412 bunches after its START, about 600 bunches into the conversion
    fall = start + 1212
    scenario.read(0, "AQ_LEVEL", 1, at=fall + ADC_SETTLE + 600 - 1412)
    scenario.add(fall, "conv 0")
    scenario.add(fall + 4, "conv 1")
    scenario.add(fall + 1400, "wait conv")
    scenario.cursor = fall + 1410
    bunch = scenario.readout(scenario.cursor)
    scenario.cursor = bunch + 20
    scenario.end()
    return {"records": 4, "columns": 19, "aq_level": [(0, 1)]}


# Gain selection cases


def dual_time(channel):
    return 500 + 50 * channel


@case(seed=23)
def case_train_gain_full(scenario):
    """Every chip fills its 16 columns at 12 bits in AUTO: charges of both gains, a high-gain overflow in every
    column, which runs the charge run to full count, and every time near full scale."""
    scenario.prologue(dual_time=(4093.2, 0.2))
    for chip in range(CHIPS):
        scenario.gain_ctrl(chip, GAIN_AUTO, scenario.rng.randrange(0x900, 0xD00))
    start = scenario.cursor + 20
    first, _last = scenario.acquisition(start, 200)
    for chip in range(CHIPS):
        for index in range(16):
            channels = scenario.rng.sample(range(CHANNELS), 5)
            kinds = ["overflow"] + [scenario.rng.choice(("high", "low", "overflow")) for _channel in channels[1:]]
            scenario.dual_hit(first + 3 * index + chip % 2, chip, channels, kinds, time=(4093.2, 0.2))
    bunch, _bound = scenario.conversion(start + 212)
    scenario.readout(bunch)
    scenario.cursor = bunch + 20

    # A high-gain timeout in AUTO is no fault, and every channel picked low is counted
    scenario.read(0, "CNT_CONV_TIMEOUT", 4)
    scenario.read(3, "CNT_GAIN_LOW", 2)
    scenario.end(400000)
    return {"records": 4, "readouts": 1, "columns": 64, "conv_fault": {},
            "modes": {chip: [GAIN_AUTO] for chip in range(CHIPS)},
            "picks": {chip: ["AUTO high", "AUTO low", "AUTO high-gain timeout"] for chip in range(CHIPS)},
            "counters": {(0, "CNT_CONV_TIMEOUT"): 0, (0, "CNT_CONV_STUCK"): 0}, "nonzero_reads": [(3, "CNT_GAIN_LOW")]}


@case(seed=24)
def case_train_gain_saturation(scenario):
    """Saturation mid-train in AUTO: depth 4 in chips 1 and 2 with blind and dropped hits of both gains and a veto
    in the bunch of a new hit; chip 0 also in AUTO and chip 3 in EXTERNAL."""
    scenario.prologue(dual_time=dual_time)
    for chip in (1, 2):
        scenario.write(chip, "DEPTH", 4)
    for chip in (0, 1, 2):
        scenario.gain_ctrl(chip, GAIN_AUTO, scenario.rng.randrange(0x800, 0xD00))
    start = scenario.cursor + 20
    scenario.add(start, f"gain 3 {scenario.rng.getrandbits(CHANNELS):09x}")
    first, last = scenario.acquisition(start, 200)
    kinds = ("high", "low", "overflow")
    for chip in (1, 2):
        bunch = first
        for index in range(10):
            scenario.dual_hit(bunch, chip, [index, index + 20], [kinds[index % 3], kinds[(index + chip) % 3]])
            if index == 1 and chip == 1:
                # The veto of the next bunch cancels this column and keeps the new hit
                scenario.dual_hit(bunch + 1, chip, [30], ["overflow"])
                scenario.add(bunch + 1, f"veto {chip}")
            bunch += 2 if index < 5 else 3
    scenario.random_dual_hits(0, first, last, 2)
    scenario.random_dual_hits(3, first, last, 2)
    bunch, _bound = scenario.conversion(start + 212)
    bunch = scenario.readout(bunch)
    scenario.cursor = bunch + 20
    scenario.read(1, "CNT_BLIND", 2)
    scenario.read(1, "CNT_DROPPED_HITS", 2)
    scenario.read(2, "CNT_GAIN_LOW", 2)
    scenario.end()
    return {"records": 4, "saturated": [1, 2],
            "modes": {0: [GAIN_AUTO], 1: [GAIN_AUTO], 2: [GAIN_AUTO], 3: [GAIN_EXTERNAL]},
            "picks": {chip: ["AUTO high", "AUTO low", "AUTO high-gain timeout"] for chip in (1, 2)},
            "nonzero_reads": [(1, "CNT_BLIND"), (1, "CNT_DROPPED_HITS"), (2, "CNT_GAIN_LOW")]}


@case(seed=25)
def case_train_gain_chain(scenario):
    """The chain in AUTO with high-gain codes around SWITCH, faults of each gain and a high-gain pedestal subtracted,
    then two trains with random modes per chip, the second with chip 2 in AUTO at 10 bits and SWITCH off the
    10-bit step, and chip 3 in AUTO with SWITCH 0, which picks every channel low."""
    scenario.prologue(dual_time=dual_time)

    # Chip 1's write sets bits 3:2 of GAIN_CTRL, which read 0; chip 2 subtracts a high-gain pedestal
    switches = [0x800, 0xC00, 0xA02, 0x600]
    for chip in range(CHIPS):
        scenario.gain_ctrl(chip, GAIN_AUTO | (0b1100 if chip == 1 else 0), switches[chip])
    scenario.indirect_write(2, CHANNELS + 5, ped_entry(ped=16 * 100))
    scenario.write(2, "PED_CTRL", 0b0011)

    # Train in AUTO: codes one below, at and one above SWITCH; an overflow of both gains; a stuck low-gain
    # comparator on a channel picked high
    start = scenario.cursor + 20
    first, last = scenario.acquisition(start, 200)
    for channel, offset in ((3, -1), (4, 0), (5, 1)):
        scenario.switch_hit(first + 10, 0, channel, offset)
    scenario.dual_hit(first + 30, 0, [7, 8], ["overflow", "high"])
    scenario.dual_hit(first + 20, 1, [9, 12], ["both", "high"])
    scenario.dual_hit(first + 40, 1, [10, 11], ["low", "overflow"])
    scenario.dual_hit(first + 15, 2, [5, 6, 7], ["high", "low", "overflow"])
    scenario.dual_hit(first + 25, 3, [12, 13], ["high", "low"])
    scenario.amdual(first + 25, 3, 14, scenario.front_ends[3].samples(14, 300.0)[0], STUCK, 900)
    scenario.random_dual_hits(3, first + 40, last, 1)
    bunch, _bound = scenario.conversion(start + 212)
    bunch = scenario.readout(bunch)
    scenario.cursor = bunch + 20
    scenario.read(1, "GAIN_CTRL", 2)

    # Trains with random modes per chip: every mode in one chip of the first; in the second, chip 2 in AUTO at
    # 10 bits and chip 3 in AUTO with SWITCH 0, whose drain counts a low pick in every cycle
    trains = [[GAIN_AUTO] * CHIPS]
    for train in range(2):
        resolution = [12] * CHIPS
        switches = list(scenario.switch)
        if train:
            modes = [scenario.rng.choice((GAIN_EXTERNAL, GAIN_AUTO, GAIN_HIGH, GAIN_LOW)) for _chip in range(CHIPS)]
            modes[2] = modes[3] = GAIN_AUTO
            resolution[2] = 10
            switches[3] = 0
            scenario.write(2, "RESOLUTION", 10)
            scenario.dual_defaults(scenario.cursor, 2, dual_time, resolution=10)
        else:
            modes = [GAIN_EXTERNAL, GAIN_AUTO, GAIN_HIGH, GAIN_LOW]
            scenario.rng.shuffle(modes)
        for chip in range(CHIPS):
            if (modes[chip], switches[chip]) != (trains[-1][chip], scenario.switch[chip]):
                scenario.gain_ctrl(chip, modes[chip], switches[chip])
        trains.append(modes)
        start = scenario.cursor + 20
        for chip in range(CHIPS):
            if modes[chip] == GAIN_EXTERNAL:
                scenario.add(start, f"gain {chip} {scenario.rng.getrandbits(CHANNELS):09x}")
        first, last = scenario.acquisition(start, 200)
        for chip in range(CHIPS):
            scenario.random_dual_hits(chip, first, last, 2, resolution=resolution[chip])
        if train:
            # Codes 0xA00 and 0xA04 lie on either side of SWITCH 0xA02
            for channel, offset in ((20, 0), (21, 1)):
                scenario.switch_hit(first + 5, 2, channel, offset, resolution=10)
        bunch, _bound = scenario.conversion(start + 212)
        bunch = scenario.readout(bunch)
        scenario.cursor = bunch + 20
    scenario.read(1, "CNT_CONV_TIMEOUT", 4)
    scenario.read(0, "CNT_GAIN_LOW", 2)
    scenario.read(3, "CNT_GAIN_LOW", 2)
    scenario.end()
    return {"records": 12, "readouts": 3, "conv_fault_records": {0: [1, 3]},
            "modes": {chip: [train_modes[chip] for train_modes in trains] for chip in range(CHIPS)},
            "picks": {0: ["AUTO high", "AUTO low", "AUTO high-gain timeout"]},
            "reads": {(1, "GAIN_CTRL"): (0xC00 << 4) | GAIN_AUTO},
            "nonzero_reads": [(0, "CNT_GAIN_LOW"), (3, "CNT_GAIN_LOW")]}


@case(seed=26)
def case_train_gain_sreset(scenario):
    """Soft resets of each domain alone in a train in AUTO, each followed by an access in the first bunch after it,
    and the next train converted in AUTO."""
    scenario.prologue(dual_time=dual_time)
    for chip in range(CHIPS):
        scenario.gain_ctrl(chip, GAIN_AUTO, scenario.rng.randrange(0x800, 0xD00))
    start = scenario.cursor + 20
    scenario.add(start, "acq 1")
    usable = start + FE_SETTLE + 2
    scenario.random_dual_hits(0, usable + 10, usable + 300, 3)
    scenario.random_dual_hits(3, usable + 10, usable + 300, 4)

    # A bunch soft reset of chip 1 loses its columns; a hit comes in the first bunch after it, and the next
    # START on the bus is the first it allows
    scenario.dual_hit(usable + 20, 1, [2, 3], ["high", "overflow"])
    after = scenario.soft_reset(1, "bunch", at=usable + 40)
    scenario.dual_hit(after, 1, [4, 5], ["low", "overflow"])

    # A core soft reset of chip 2 keeps its columns, with a hit in the first bunch after it
    scenario.dual_hit(usable + 30, 2, [6, 7], ["overflow", "low"])
    write = after - SRESET_BUNCHES - 1 + I2C_BUS_FREE_BUNCHES
    after = scenario.soft_reset(2, "core", at=write)
    scenario.dual_hit(after, 2, [8, 9], ["high", "overflow"])

    # A core soft reset of chip 3 inside its four 12-bit columns loses its map; GAIN_CTRL of chip 3 is read
    # as early as the bus allows after it
    write = after - SRESET_BUNCHES - 1 + I2C_BUS_FREE_BUNCHES
    stop = write + i2c_write_stop(1)
    fall = stop - 200
    scenario.add(fall - 12, "acq 0")
    scenario.add(fall, "conv 0")
    scenario.add(fall + 4, "conv 1")
    after = scenario.soft_reset(3, "core", at=write)
    end = scenario.read(3, "GAIN_CTRL", 2, at=after - SRESET_BUNCHES - 1 + I2C_BUS_FREE_BUNCHES)
    scenario.add(end + 10, "wait conv")
    scenario.cursor = end + 20
    bunch = scenario.readout(scenario.cursor)

    # The next train converts every chip in AUTO, chip 3 with the soft-reset bit
    scenario.cursor = bunch + 20
    first, last = scenario.acquisition(scenario.cursor + 20, 200)
    for chip in range(CHIPS):
        scenario.random_dual_hits(chip, first, last, 2)
    bunch, _bound = scenario.conversion(last + 16)
    bunch = scenario.readout(bunch)
    scenario.cursor = bunch + 20
    scenario.read(1, "GAIN_CTRL", 2)
    scenario.read(0, "CNT_GAIN_LOW", 2)
    scenario.end()
    return {"records": 8, "readouts": 2, "soft_reset_records": {0: [], 1: [0], 2: [0], 3: [0, 1]},
            "modes": {0: [GAIN_AUTO, GAIN_AUTO], 1: [GAIN_AUTO, GAIN_AUTO], 2: [GAIN_AUTO, GAIN_AUTO], 3: [GAIN_AUTO]},
            "picks": {chip: ["AUTO high", "AUTO low", "AUTO high-gain timeout"] for chip in range(CHIPS)},
            "reads": {(3, "GAIN_CTRL"): None, (1, "GAIN_CTRL"): None}, "nonzero_reads": [(0, "CNT_GAIN_LOW")]}


# Drops of cut maps

from gr_train_model import (  # noqa: E402
    COLUMNS,
    LAST_BIT_TO_NEXT_TOKEN,
    MARGIN,
    TOKEN_TO_FIRST_BIT,
    WORD_BITS,
    hold_words,
    record_bits,
)

# Stored values of the drop cases are low, so that a 12-bit column converts in about 6 bunch clocks and a short
# train ends its conversion soon after the cut map has left the train map
LOW_VALUES = (20, 160)
FULL_SCALE = (4093.2, 0.2)
MAP_COLUMN_WORDS = 1 + 2 * CHANNELS

# ADC_SETTLE of a chip whose token must come before its conversion starts, longer than four empty records
LATE_SETTLE = (250, 400)

# Column counts of a train that saturates, or not, whatever the edge: with 13 columns committed the two
# columns still open decide it
UNSPLIT_COLUMNS = [2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 14, 15, 16]


def low_prologue(scenario):
    """Prologue with low stored values in every cell."""
    scenario.add(0, "build train")
    scenario.add(0, "mode exact")
    scenario.add(0, f"chips {CHIPS}")
    for chip in range(CHIPS):
        scenario.add(0, f"chipid {chip} {0x31 + chip:02x}")
        scenario.add(0, f"gain {chip} 0")
        for channel in range(CHANNELS):
            scenario.amdef(0, chip, channel, 20 + 3 * channel + 8 * chip, 30 + 2 * channel)
    scenario.add(0, "acq 0")
    scenario.add(0, "conv 1")


class DropChain:
    """Settings, maps and records of the four chips over the trains of a drop case."""

    def __init__(self, scenario):
        self.scenario = scenario
        self.rng = scenario.rng
        self.hold = [REG["HOLD_LIMIT"][3]] * CHIPS
        self.settle = [REG["ADC_SETTLE"][3]] * CHIPS
        self.maps = [None] * CHIPS
        self.flagged = [False] * CHIPS
        self.map_flagged = [False] * CHIPS
        self.records = [0] * CHIPS
        self.soft_reset_records = {chip: [] for chip in range(CHIPS)}
        self.cut = set()
        self.columns = 0
        self.readouts = 0
        self.events = []
        self.free = 0

    def clear(self, start, span):
        """First start from this one whose write ends clear of every token and record end on the chain."""
        while any(abs(start + span - bunch) <= MARGIN + 2 for event in self.events for bunch in event):
            start += MARGIN
        return start

    def configure(self, chip, settle, hold):
        """ADC_SETTLE and HOLD_LIMIT of one chip in one write."""
        start = self.clear(self.scenario.cursor, i2c_write_span(4))
        self.scenario.write(chip, "ADC_SETTLE", settle | hold << 16, nbytes=4, at=start)
        self.settle[chip], self.hold[chip] = settle, hold

    def train(self, start, columns, values=None, spacing=3, extra=0):
        """Acquisition with one hit bunch per column of each chip; returns the fall of start-acquisition.

        spacing must be odd.
        """
        slots = max(columns) + 1 + extra
        length = FE_SETTLE + 8 + spacing * slots
        first, last = self.scenario.acquisition(start, length)
        for chip, count in enumerate(columns):
            bunches = sorted(self.rng.sample(range(first, last + 1, spacing), count))

            # Once 15 columns are committed the last one is free only every other bunch, so the 16th hit follows
            # the 15th by an odd count
            if count == COLUMNS:
                bunches[-1] = bunches[-2] + spacing
            for bunch in bunches:
                channels = self.rng.sample(range(CHANNELS), self.rng.randint(1, 4))
                if values is None:
                    charges = [self.rng.randint(*LOW_VALUES) for _channel in channels]
                    times = [self.rng.randint(*LOW_VALUES) for _channel in channels]
                else:
                    charges = times = [values] * len(channels)
                self.scenario.hit(bunch, chip, channels, charges, times)
        return start + length

    def convert(self, fall, columns, wait=None):
        """Fall of start-conversion and the wait for every o_chip_sat; returns the bunch of the wait."""
        self.scenario.add(fall, "conv 0")
        self.scenario.add(fall + 4, "conv 1")
        wait = fall + max(self.settle) + 3 if wait is None else wait
        self.scenario.add(wait, "wait conv")
        for chip, count in enumerate(columns):
            self.maps[chip] = count
            self.map_flagged[chip] = self.flagged[chip]
            self.flagged[chip] = False
        return wait

    def token(self, at, converting=()):
        """Token at this bunch; returns the records as (chip, columns, words sent, words) and the chain end."""
        self.scenario.add(at, "token")
        self.readouts += 1
        records = []
        for chip in range(CHIPS):
            columns = None if chip in converting else self.maps[chip]
            words = sent = 0
            if columns is not None:
                words = columns * MAP_COLUMN_WORDS
                sent = min(words, hold_words(self.hold[chip]))
                if sent < words:
                    self.cut.add(chip)
                if self.map_flagged[chip]:
                    self.soft_reset_records[chip].append(self.records[chip])
                self.columns += columns
                self.maps[chip] = None
            self.records[chip] += 1
            end = at + TOKEN_TO_FIRST_BIT + record_bits(0) + WORD_BITS * sent + LAST_BIT_TO_NEXT_TOKEN
            self.events.append((at, end))
            records.append((chip, columns, sent, words, end))
            at = end
        self.free = at
        return records, at

    def intent(self):
        return {"records": sum(self.records), "readouts": self.readouts, "columns": self.columns,
                "cut": sorted(self.cut), "soft_reset_records": self.soft_reset_records}


def drop_note(records):
    """Cut records of a token."""
    cut = [f"chip {chip} {columns} columns cut after {sent} of {words} words"
           for chip, columns, sent, words, _end in records if columns is not None and sent < words]
    return ", ".join(cut) if cut else "no record cut"


def random_hold(rng, low=50, high=1400):
    """Hold limit that keeps a one-column record whole in more than half the draws."""
    whole = record_bits(1) + 2
    if low < whole <= high and rng.random() < 0.6:
        return rng.randint(whole, high)
    return rng.randint(low, min(high, whole - 1))


def drop_round(chain, number, kind, last):
    """One round: a train cut by the hold limits, a short train as soon as the DAQ allows, and its token.

    Chip 3 drops the rest of its map in every round, because only the last chip on the chain releases the line
    within a few bunch clocks of the end of the readout. With kind "map" that token reads the short train. With
    "no_map" an earlier token passes chip 3 while its conversion waits for a long ADC_SETTLE. With "core" the
    soft reset of chip 3 reaches it while it sends the end-of-event word of its cut record, which leaves nothing
    to drop. With "bunch" the STOP of that reset comes just after the end of the readout, so that the reset may
    reach chip 3 before its drop has ended.
    """
    scenario, rng = chain.scenario, chain.rng

    # Columns of each chip in both trains; chip 0 also drops in some rounds
    first = [0, 0, 0, rng.choice(UNSPLIT_COLUMNS[3:])]
    second = [0, 0, 0, rng.choice((0, 1, 1, 2))]
    if kind in ("bunch", "core"):
        first[3] = rng.randint(14, 16)
    elif kind == "map" and chain.hold[0] <= 1400 and rng.random() < 0.5:
        first[0] = rng.choice(UNSPLIT_COLUMNS)
        second[0] = rng.randint(0, 1)

    # Train cut by the hold limits
    start = max(scenario.cursor + 20, chain.free + 2)
    fall = chain.train(start, first) + rng.randint(4, 8)
    wait = chain.convert(fall, first)
    token = wait + 1 + rng.randint(0, 10)
    records, end = chain.token(token)
    text = f"round {number} ({kind}): {drop_note(records)}"

    if kind in ("bunch", "core"):
        # The write starts after the token, so that its STOP keeps time with the chain
        release = end - LAST_BIT_TO_NEXT_TOKEN
        if kind == "core":
            # Keep the STOP clear of the chain end and let the reset reach chip 3 before the release
            low, high = release - EOE_BITS + 1, min(release - SRESET_BUNCHES, end - MARGIN)
        else:
            low, high = end + 1, end + 6
        low = max(low, token + 2 + i2c_write_stop(1))
        if low > high:
            raise ValueError(f"round {number}: no room for the soft reset of chip 3 before bunch {high}")
        stop = rng.randint(low, high)
        after = scenario.soft_reset(3, kind, stop - i2c_write_stop(1))
        chain.flagged[3] = True
        text += f", {kind} soft reset of chip 3 with its STOP {stop - release} bunch clocks after its release"
        rise = max(after, end + 2) + rng.randint(0, 3)
    else:
        scenario.add(token + 1, "wait readout")
        rise = token + 2 + (rng.randint(0, 3) if any(second) else 0)

    # Short train as soon as the DAQ allows; without a filled column it converts while chip 3 still drops
    fall = held_train(chain, rise, second, first=FE_SETTLE + 2) + (rng.randint(0, 2) if any(second) else 0)
    if kind == "no_map":
        # The early token finds chips 0 to 2 converted and chip 3 still waiting for ADC_SETTLE
        early = fall + max(chain.settle[:3]) + 4 + MARGIN + rng.randint(1, 20)
        records, end = chain.token(early, converting=[3])
        wait = chain.convert(fall, second, wait=max(end + 2, fall + chain.settle[3] + 3))
        text += f"; token {early - fall} bunch clocks after the fall of start-conversion"
    else:
        wait = chain.convert(fall, second)
    token = wait + 1 + rng.randint(0, 10)
    records, end = chain.token(token)
    scenario.writer.comment(f"{text}; next train with columns {second}, its token {token - wait - 1} bunch "
                            f"clocks after the wait, {drop_note(records)}")
    scenario.cursor = max(scenario.cursor, token + 2)
    if last:
        scenario.add(token + 1, "wait readout")
        scenario.cursor = token + 20


@case(seed=43)
def case_train_drop_random(scenario):
    """Rounds of a train whose records are cut by random hold limits, a short train of random size as soon as
    the DAQ allows, and its token 0 to 10 bunch clocks after every o_chip_sat has fallen: map records, a
    no-map record for a token in CONVERSION, and a core and a bunch soft reset of the dropping chip."""
    low_prologue(scenario)
    chain = DropChain(scenario)
    rng = scenario.rng
    chain.configure(0, rng.randint(0, 2), rng.randint(50, 300))

    # Chip 3 takes new settings in every round, written while the chain reads the round before
    kinds = ["map", "map", "core", "no_map", "map", "bunch", "map"]
    for number, kind in enumerate(kinds):
        settle = rng.randint(*LATE_SETTLE) if kind == "no_map" else rng.randint(0, 2)
        if kind in ("bunch", "core"):
            hold = rng.randint(1300, 1400)
        else:
            hold = random_hold(rng, high=600 if kind == "no_map" else 1400)
        chain.configure(3, settle, hold)
        drop_round(chain, number, kind, number == len(kinds) - 1)
    scenario.end()
    intent = chain.intent()
    intent["drop_waits"] = {0: [], 3: [1, 9]}
    return intent


# Codes of every cell of a full memory that follows a cut map, and the bunches of its packed hits
NEAR_FULL_SCALE = (3990, 4090)
PACKED_BUNCHES = 20


def near_full_scale(rng):
    return exact_value(rng.randint(*NEAR_FULL_SCALE), 12)


def sparse_train(chain, rise, chip):
    """One hit on one channel in every other bunch until the 16 columns of one chip are filled; returns the fall
    of start-acquisition."""
    scenario, rng = chain.scenario, chain.rng
    first = rise + FE_SETTLE + 4
    bunches = [first + 2 * index for index in range(COLUMNS - 1)]

    # Once 15 columns are committed the last one opens only in every other bunch, out of step with these hits
    bunches.append(bunches[-1] + 3)
    for bunch in bunches:
        scenario.hit(bunch, chip, [rng.randrange(CHANNELS)], [rng.randint(*LOW_VALUES)], [rng.randint(*LOW_VALUES)])
    fall = bunches[-1] + 4
    scenario.add(rise, "acq 1")
    scenario.add(fall, "acq 0")
    scenario.cursor = max(scenario.cursor, fall + 10)
    return fall


def packed_train(chain, rise, chips):
    """A full memory near full scale in each of these chips, with hits in almost every bunch, even channels in
    even bunches and odd channels in odd ones; returns the fall of start-acquisition."""
    scenario, rng = chain.scenario, chain.rng
    for chip in chips:
        for channel in range(CHANNELS):
            scenario.amdef(rise, chip, channel, near_full_scale(rng), near_full_scale(rng))
    first = rise + FE_SETTLE + 4
    for index in range(PACKED_BUNCHES):
        # Leave out the bunch after the 16th column, whose hit is blind or dropped depending on the edge, which the
        # model cannot tell
        if index == COLUMNS:
            continue
        for chip in chips:
            channels = rng.sample(range(index % 2, CHANNELS, 2), rng.randint(1, 4))
            scenario.hit(first + index, chip, channels, [near_full_scale(rng) for _channel in channels],
                         [near_full_scale(rng) for _channel in channels])
    fall = first + PACKED_BUNCHES + 3
    scenario.add(rise, "acq 1")
    scenario.add(fall, "acq 0")
    scenario.cursor = max(scenario.cursor, fall + 10)
    return fall


def full_after_cut(chain, cut, holds, sparse=False):
    """Maps cut after a few words by small hold limits, then a full memory in the same chips from the bunch clock
    after the chain end, read out whole; returns the cut and full records of each chip for the intent."""
    scenario, rng = chain.scenario, chain.rng
    chips = sorted(cut)
    default = REG["HOLD_LIMIT"][3]

    # Set small hold limits, taken at the rise of the cut train
    for chip in chips:
        scenario.write(chip, "HOLD_LIMIT", holds[chip])
    columns = [cut.get(chip, 0) for chip in range(CHIPS)]
    start = scenario.cursor + 20

    # Bring the stored values back down, so that the cut train converts in a few bunch clocks a column
    for chip in chips:
        for channel in range(CHANNELS):
            scenario.amdef(start, chip, channel, rng.randint(*LOW_VALUES), rng.randint(*LOW_VALUES))
    if sparse:
        fall = sparse_train(chain, start, chips[0]) + 3
    else:
        fall = chain.train(start, columns) + rng.randint(4, 8)
    wait = chain.convert(fall, columns)

    # Restore the default hold limits before the token, so that the rise of the full train takes them
    scenario.cursor = wait + 1
    for chip in chips:
        scenario.write(chip, "HOLD_LIMIT", default)
    token = scenario.cursor + rng.randint(0, 10)
    for chip in chips:
        chain.hold[chip] = holds[chip]
    cut_indices = {chip: chain.records[chip] for chip in chips}
    records, end = chain.token(token)
    for chip in chips:
        chain.hold[chip] = default
    scenario.add(token + 1, "wait readout")

    # Fill every column from the bunch clock after the last end-readout
    rise = token + 2 + rng.randint(0, 3)
    fall = packed_train(chain, rise, chips) + 3
    wait = chain.convert(fall, [COLUMNS if chip in cut else 0 for chip in range(CHIPS)])

    # Count the words of each cut map still to drop at the fall of start-conversion
    left = {chip: words - sent - (end - chip_end) - (fall - token - 1)
            for chip, _columns, sent, words, chip_end in records if chip in cut}
    if min(left.values()) <= 0:
        raise ValueError(f"cut maps dropped before the full memory converts: {left}")
    token = wait + 1 + rng.randint(0, 10)
    full_indices = {chip: chain.records[chip] for chip in chips}
    full_records, _end = chain.token(token)
    scenario.add(token + 1, "wait readout")
    scenario.cursor = token + 20
    words = ", ".join(f"chip {chip} {count}" for chip, count in left.items())
    scenario.writer.comment(f"cut train: {drop_note(records)}; words still to drop at the fall of start-conversion of "
                            f"the full train, about: {words}; full train: {drop_note(full_records)}")
    return ({(chip, cut_indices[chip]): cut[chip] for chip in chips},
            {chip: [full_indices[chip]] for chip in chips})


@case(seed=44)
def case_train_drop_full(scenario):
    """Full memories at 12 bits near full scale, each converted as soon as the DAQ allows after a map cut by a
    small hold limit, while the rest of the cut map is dropped, and read out whole.

    First every chip with 16 columns cut by hold limits of 50 to 300, chip 3 alone reading its full memory.
    Then chips 2 and 3 with 15 and 10 columns, and last chip 3 alone with 16 columns of one hit each, every other
    bunch, cut by a hold limit of 195.
    """
    low_prologue(scenario)
    chain = DropChain(scenario)
    rng = scenario.rng
    for chip in range(CHIPS):
        chain.hold[chip] = rng.randint(50, 300)
        scenario.write(chip, "HOLD_LIMIT", chain.hold[chip])

    # Cut train; chip 3 takes the default hold limit during this acquisition, so that the next map fits
    full = [COLUMNS] * CHIPS
    start = scenario.cursor + 20
    extra = (i2c_write_span(2) + 100) // 3
    fall = chain.train(start, full, extra=extra) + rng.randint(4, 8)
    scenario.write(3, "HOLD_LIMIT", REG["HOLD_LIMIT"][3], at=start + 10)
    wait = chain.convert(fall, full)
    token = wait + 1 + rng.randint(0, 10)
    records, _end = chain.token(token)
    chain.hold[3] = REG["HOLD_LIMIT"][3]
    scenario.add(token + 1, "wait readout")
    text = drop_note(records)

    # Full memory near full scale as soon as the DAQ allows
    rise = token + 2
    for chip in range(CHIPS):
        for channel in range(CHANNELS):
            scenario.amdef(rise, chip, channel, FULL_SCALE, FULL_SCALE)
    fall = chain.train(rise, full, values=FULL_SCALE) + rng.randint(4, 8)
    wait = chain.convert(fall, full)
    token = wait + 1 + rng.randint(0, 10)
    records, _end = chain.token(token)
    scenario.add(token + 1, "wait readout")
    scenario.writer.comment(f"cut train: {text}; full train: {drop_note(records)}")
    scenario.cursor = token + 20
    cut_maps, full_maps = {}, {3: [chain.records[3] - 1]}

    # Cut chips 2 and 3, the last on the chain, so that few records follow while they drop
    middle = full_after_cut(chain, {2: 15, 3: 10}, {2: rng.randint(70, 300), 3: rng.randint(70, 300)})

    # Cut chip 3 alone after nine map words
    last = full_after_cut(chain, {3: COLUMNS}, {3: 195}, sparse=True)
    for cuts, fulls in (middle, last):
        cut_maps.update(cuts)
        for chip, indices in fulls.items():
            full_maps.setdefault(chip, []).extend(indices)
    scenario.end(400000)
    return {**chain.intent(), "cut_maps": cut_maps, "full_maps": full_maps}


from gr_train_model import CORE_PER_BUNCH, DROP_TO_END_BUNCHES, HOLD_MIN, PIN_SLACK  # noqa: E402

# Bunch clocks from the release of the line to the fall of o_chip_sat at the latest: the dropping, the end of
# CONVERSION after it and the output register
RELEASE_TO_SAT = 24 + DROP_TO_END_BUNCHES + PIN_SLACK

# Stimulus bunches from the release of the last chip's line to the wait for a train without a filled column, two
# bunches after its conversion starts at ADC_SETTLE 0. With the wait limit of 19 in tests.txt, o_chip_sat must
# then fall within 31 bunch clocks of the release.
RELEASE_TO_CUT_WAIT = 12


def exact_hold_limit(words):
    """Smallest HOLD_LIMIT that lets this many map words through."""
    if not words:
        return HOLD_MIN
    return HOLD_ROOM + TOKEN_TO_FIRST_BIT + HEADER_BITS + WORD_BITS * (words - 1)


def conversion_bound(fall, columns, resolution, settle):
    """Bunch by which the model's longest conversion of these columns has ended."""
    return max(fall + settle[chip] + 4 + int(-(-count * column_cycles(resolution[chip]) // CORE_PER_BUNCH))
               for chip, count in enumerate(columns))


class CutRounds:
    """Rounds of a map of chip 3 cut at a chosen word, each followed at once by the next train."""

    def __init__(self, scenario):
        self.scenario = scenario
        self.rng = scenario.rng
        self.chain = DropChain(scenario)
        self.resolution = [12] * CHIPS
        self.sent = {0: [], 3: []}
        self.whole = {3: []}

    def set(self, chip, register, value):
        """Write one register of a chip clear of the chain, before the next rise of start-acquisition."""
        start = self.chain.clear(self.scenario.cursor, i2c_write_span(REG[register][1]))
        self.scenario.write(chip, register, value, at=start)
        if register == "HOLD_LIMIT":
            self.chain.hold[chip] = value
        elif register == "RESOLUTION":
            self.resolution[chip] = value
        elif register == "ADC_SETTLE":
            self.chain.settle[chip] = value

    def note_sent(self, columns):
        for chip in (0, 3):
            if columns[chip]:
                words = columns[chip] * MAP_COLUMN_WORDS
                self.sent[chip].append((self.chain.records[chip], min(words, hold_words(self.chain.hold[chip])), words))

    def round(self, columns, sent, next_columns, chip0_columns=0):
        """A train cut after sent map words, the next train from the bunch after the chain's end-readout, and its
        token. A next train of 16 columns is a full memory, whose hold limit is written during the cut train."""
        scenario, chain, rng = self.scenario, self.chain, self.rng
        if sent != hold_words(chain.hold[3]):
            raise ValueError(f"hold limit {chain.hold[3]} sends {hold_words(chain.hold[3])} words, not {sent}")
        full = next_columns == COLUMNS

        # Cut train, long enough with a full memory next for the new hold limit to be written before its token
        first = [chip0_columns, 0, 0, columns]
        rise = scenario.cursor + 20
        extra = 0
        if full:
            span = i2c_write_span(REG["HOLD_LIMIT"][1])
            length = FE_SETTLE + 8 + 3 * (columns + 1)
            bound = conversion_bound(rise + length + 2, first, self.resolution, self.chain.settle)
            shortfall = rise + 5 + span + MARGIN + 4 - bound
            extra = max(0, -(-shortfall // 3))
        fall = chain.train(rise, first, extra=extra) + 2
        wait = conversion_bound(fall, first, self.resolution, self.chain.settle)
        chain.convert(fall, first, wait=wait)
        if full:
            scenario.write(3, "HOLD_LIMIT", exact_hold_limit(next_columns * MAP_COLUMN_WORDS), at=rise + 5)
        self.note_sent(first)
        records, end = chain.token(wait + 1 + rng.randint(0, 3))
        release = end - LAST_BIT_TO_NEXT_TOKEN
        text = f"{columns} columns, {sent} map words sent: {drop_note(records)}"
        if full:
            chain.hold[3] = exact_hold_limit(next_columns * MAP_COLUMN_WORDS)
            for channel in range(CHANNELS):
                scenario.amdef(end, 3, channel, FULL_SCALE, FULL_SCALE)

        # Next train from the bunch after the last end-readout
        second = [0, 0, 0, next_columns]
        if full:
            fall = chain.train(end + 1, second, values=FULL_SCALE) + 2
            # Wait in the last bunch before the model would end the conversion itself
            wait = conversion_bound(fall, second, self.resolution, self.chain.settle) + MARGIN - 1
        elif next_columns:
            fall = chain.train(end + 1, second) + 2
            bound = conversion_bound(fall, second, self.resolution, self.chain.settle)
            wait = max(release + RELEASE_TO_SAT, bound)
        else:
            # Start-conversion two bunches after a short acquisition, so that the conversion starts while the
            # rest of the cut map may still be dropped, and the wait ends with the fall of o_chip_sat
            scenario.acquisition(end + 1, 4)
            fall = end + 7
            wait = release + RELEASE_TO_CUT_WAIT
        chain.convert(fall, second, wait=wait)
        if next_columns:
            self.whole[3].append(chain.records[3])
        token = wait + 1 + rng.randint(1, 4)
        records, end = chain.token(token)
        scenario.writer.comment(f"{text}; next train of {next_columns} columns, start-conversion "
                                f"{fall - release} bunch clocks after the release, {drop_note(records)}")
        scenario.cursor = max(scenario.cursor, end)


@case(seed=45)
def case_train_drop_cut(scenario):
    """Maps of 1, 5, 10 and 16 columns in the last chip cut by the hold limit at every point of the map, each
    followed from the bunch after the chain's end-readout by a train of 0 to 3 columns, and at the end by a full
    memory at 12 bits; chip 0 cuts its map of one column in some rounds."""
    low_prologue(scenario)
    rounds = CutRounds(scenario)
    rng = scenario.rng

    # Convert chip 3 at 8 bits, so that its trains convert soon, and start every conversion at the fall of
    # start-conversion; chip 0 sends 34 map words
    rounds.set(3, "RESOLUTION", 8)
    rounds.chain.configure(0, 0, hold_limit_for(34))
    for chip in (1, 2):
        rounds.set(chip, "ADC_SETTLE", 0)

    # Map words that the hold limit lets through, with the map columns and the next train's columns of each round.
    # The limit is the largest that sends those words, or the smallest where a whole map would not fit otherwise.
    groups = [
        (1, [(1, 0), (5, 0), (10, 0), (16, 0)]),
        (5, [(1, 0), (5, 0)]),
        (40, [(1, 0), (5, 0)]),
        (68, [(1, 0), (5, 0)]),
        (72, [(1, 0), (10, 0)]),
        (73, [(1, 0), (16, 1)]),
        (185, [(5, 2)]),
        (340, [(5, 0)]),
        (364, [(5, 3)]),
        (365, [(5, 2)]),
        (400, [(10, 1), (16, 0)]),
        (729, [(10, 3)]),
        (0, [(1, 0), (5, 0), (10, 0), (16, COLUMNS)]),
    ]
    for words, cuts in groups:
        smallest = words in (5, 73, 365)
        limit = exact_hold_limit(words) + (0 if smallest or not words else WORD_BITS - 1)
        if rounds.chain.settle[3]:
            rounds.chain.configure(3, 0, limit)
        else:
            rounds.set(3, "HOLD_LIMIT", limit)
        for columns, next_columns in cuts:
            full = next_columns == COLUMNS
            if full:
                rounds.set(3, "RESOLUTION", 12)
            rounds.round(columns, words, next_columns, 1 if rng.random() < 0.4 and not full else 0)

    # Truncated records of both chips
    scenario.cursor += 20
    scenario.read(0, "CNT_TRUNCATED", 2)
    scenario.read(3, "CNT_TRUNCATED", 2)
    scenario.end(400000)
    intent = rounds.chain.intent()
    intent.update({"sent": rounds.sent, "whole": rounds.whole})
    return intent


# Checks of each case against its intent


def check_case(name, model, intent):
    problems = []
    if model.ambiguous:
        problems.extend(f"ambiguous: {text}" for text in model.ambiguous)
    if model.stim.warnings:
        problems.extend(f"warning: {text}" for text in model.stim.warnings)
    if "records" in intent and len(model.records) != intent["records"]:
        problems.append(f"{len(model.records)} records, intended {intent['records']}")
    if "readouts" in intent and model.readouts != intent["readouts"]:
        problems.append(f"{model.readouts} readouts, intended {intent['readouts']}")
    if "columns" in intent:
        columns = sum(len(record.columns) for record in model.records)
        if columns != intent["columns"]:
            problems.append(f"{columns} columns, intended {intent['columns']}")
    for chip in intent.get("saturated", []):
        if not any(record.chip == chip and record.eoe >> 24 & 1 for record in model.records):
            problems.append(f"chip {chip} not saturated")
    for chip in intent.get("soft_reset", []):
        if not any(record.chip == chip and record.eoe >> 25 & 1 for record in model.records):
            problems.append(f"chip {chip} has no record with the soft-reset bit")
    for chip in intent.get("cut", []):
        if not any(record.chip == chip and record.eoe >> 27 & 1 for record in model.records):
            problems.append(f"chip {chip} record not cut")
    for chip, trains in intent.get("drop_waits", {}).items():
        seen = [number for number, _earliest, _latest in model.chips[chip].drop_waits]
        if seen != trains:
            problems.append(f"chip {chip}: trains {seen} converted while a cut map is still dropped, intended {trains}")
    together = [model.chips[chip].drop_waits[-1][1] for chip in intent.get("drops_together", [])
                if model.chips[chip].drop_waits]
    if together and max(together) - min(together) > 2:
        problems.append(f"drops of chips {intent['drops_together']} end at bunches {together}, not together")
    for chip, indices in intent.get("whole", {}).items():
        records = [record for record in model.records if record.chip == chip]
        for index in indices:
            record = records[index]
            if not record.columns or record.eoe & TRUNCATED or record.cut_low != len(record.words):
                problems.append(f"chip {chip} record {index} not a whole map")
    for chip, cuts in intent.get("sent", {}).items():
        records = [record for record in model.records if record.chip == chip]
        for index, sent, words in cuts:
            if index >= len(records):
                problems.append(f"chip {chip} has no record {index}")
                continue
            record = records[index]
            if len(record.words) != words or (record.cut_low, record.cut_high) != (sent, sent):
                problems.append(f"chip {chip} record {index}: {record.cut_low} to {record.cut_high} of "
                                f"{len(record.words)} map words sent, intended {sent} of {words}")
    for chip, indices in intent.get("maps", {}).items():
        records = [record for record in model.records if record.chip == chip]
        for index in indices:
            if records[index].eoe >> 26 & 1 or records[index].eoe & TRUNCATED:
                problems.append(f"chip {chip} record {index} not the map of its train")
    for chip, count in intent.get("drop_chains", {}).items():
        if len(model.chips[chip].drop_chains) != count:
            problems.append(f"chip {chip}: {len(model.chips[chip].drop_chains)} tokens while it surely drops, "
                            f"intended {count}")
    for (chip, index), columns in intent.get("cut_maps", {}).items():
        records = [record for record in model.records if record.chip == chip]
        record = records[index] if index < len(records) else None
        if record is None or len(record.columns) != columns or not record.eoe & TRUNCATED:
            problems.append(f"chip {chip} record {index} not a map of {columns} columns cut by the hold limit")
    for chip, indices in intent.get("full_maps", {}).items():
        records = [record for record in model.records if record.chip == chip]
        for index in indices:
            record = records[index] if index < len(records) else None
            if (record is None or len(record.columns) != COLUMNS or record.eoe & TRUNCATED
                    or record.cut_low != len(record.words)):
                problems.append(f"chip {chip} record {index} not a whole map of {COLUMNS} columns")
    for key, bit in (("conv_fault", CONV_FAULT), ("ped_stale", PED_STALE)):
        if key not in intent:
            continue
        for chip in range(len(model.chips)):
            records = [record for record in model.records if record.chip == chip]
            for index, record in enumerate(records):
                if bool(record.eoe & bit) != (chip in intent[key].get(index, [])):
                    problems.append(f"chip {chip} record {index}: {key} bit {int(bool(record.eoe & bit))}")
    if "aq_level" in intent:
        seen = [(chip, value & 0xFF if mask & 0xFF else None)
                for chip, _start, address, _nbytes, value, mask in model.read_results if address == REG["AQ_LEVEL"][0]]
        if seen != intent["aq_level"]:
            problems.append(f"AQ_LEVEL reads {seen}, intended {intent['aq_level']}")
    for chip, indices in intent.get("soft_reset_records", {}).items():
        records = [record for record in model.records if record.chip == chip]
        seen = [index for index, record in enumerate(records) if record.eoe & SOFT_RESET]
        if seen != indices:
            problems.append(f"chip {chip}: soft-reset bit on records {seen}, intended {indices}")
    for chip, values in intent.get("ind_data", {}).items():
        seen = [value & 0xFFFF_FFFF_FFFF_FFFF for reader, _start, address, _nbytes, value, _mask in model.read_results
                if reader == chip and address == REG["IND_DATA"][0]]
        if seen != values:
            problems.append(f"chip {chip}: IND_DATA reads {[hex(value) for value in seen]}, intended "
                            f"{[hex(value) for value in values]}")
    for index, chips in intent.get("conv_fault_records", {}).items():
        for chip in range(len(model.chips)):
            records = [record for record in model.records if record.chip == chip]
            fault = bool(records[index].eoe & CONV_FAULT)
            if fault != (chip in chips):
                problems.append(f"chip {chip} record {index}: conv_fault bit {int(fault)}")
    for chip, modes in intent.get("modes", {}).items():
        seen = [sorted({word >> MODE_SHIFT for word in record.words[len(record.columns):]})
                for record in model.records if record.chip == chip and record.columns]
        if seen != [[mode] for mode in modes]:
            problems.append(f"chip {chip}: map records in modes {seen}, intended {modes}")
    for chip, kinds in intent.get("picks", {}).items():
        missing = [kind for kind in kinds if not model.chips[chip].picks[kind]]
        if missing:
            problems.append(f"chip {chip}: no pick {', '.join(missing)}")
    for (chip, name), value in intent.get("reads", {}).items():
        results = [(seen, mask) for reader, _start, address, nbytes, seen, mask in model.read_results
                   if reader == chip and address == REG[name][0]]
        if not results or results[0][1] != (1 << (8 * REG[name][1])) - 1:
            problems.append(f"chip {chip} {name} read not known")
        elif value is not None and results[0][0] != value:
            problems.append(f"chip {chip} {name} reads {results[0][0]:x}, intended {value:x}")
    for chip, name in intent.get("nonzero_reads", []):
        results = [(seen, mask) for reader, _start, address, nbytes, seen, mask in model.read_results
                   if reader == chip and address == REG[name][0]]
        if not results or results[0][1] != (1 << (8 * REG[name][1])) - 1 or not results[0][0]:
            problems.append(f"chip {chip} {name} read not known or 0")
    for (chip, name), value in intent.get("counters", {}).items():
        if model.chips[chip].counters[name] != value:
            problems.append(f"chip {chip} {name} {model.chips[chip].counters[name]}, intended {value}")
    if "status" in intent:
        seen = [status_read(result) for result in model.read_results if result[2] in (0x48, 0x4A)]
        if seen != intent["status"]:
            problems.append(f"status reads {seen}, intended {intent['status']}")
    return problems


def status_read(result):
    """Chip, FREE_COLUMNS, AQ_LEVEL and phase name of a read from 0x48 or of TRAIN_PHASE alone."""
    chip, _start, address, nbytes, value, mask = result
    fields = [(value >> (8 * index)) & 0xFF if (mask >> (8 * index)) & 0xFF else None for index in range(nbytes)]
    fields = [None] * (address - 0x48) + fields
    phase = fields[2] if len(fields) > 2 else None
    return chip, fields[0], fields[1], None if phase is None else PHASE_NAMES[phase]


def generate(name, function, seed, out, model_out=None):
    scenario = TrainScenario(name, seed)
    intent = function(scenario)
    path = os.path.join(out, f"{name}.stim")
    scenario.writer.save(path)
    model = run_model(path)
    problems = check_case(name, model, intent)
    if model_out:
        write_outputs(os.path.join(model_out, name), path, model)
    bits = max((record.bits() for record in model.records), default=0)
    print(f"  case {name}: {len(model.records)} records, longest {bits} bits, "
          f"{'FAIL' if problems else 'ok'}")
    return problems


def main(argv=None):
    args = parse_case_args("Train-build stimulus cases", model_out=None, argv=argv)
    return run_cases("gen_train_cases", CASES, args.case or sorted(CASES),
                     partial(generate, out=args.out, model_out=args.model_out))


if __name__ == "__main__":
    sys.exit(main())
