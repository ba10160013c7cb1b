#!/usr/bin/env python3
# Top-level stimulus cases

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from case_command import model_case, parse_case_args, run_cases  # noqa: E402
import numpy  # noqa: E402
from gr_model import (  # noqa: E402
    CHANNELS,
    FLAG,
    HANDSHAKE_BUNCHES,
    PED_RESET,
    REG,
    RESET_SYNC_BUNCHES,
    TARGET_COUNTERS,
    TARGET_PED,
    TARGET_STATS,
    pedestal_finalize,
    merged_reads,
    ped_entry,
)
from gr_stim import (  # noqa: E402
    I2C_BUS_FREE_BUNCHES,
    STOP_DETECT_BUNCHES,
    code_at,
    column_bunches,
    exact_value,
    i2c_write_stop,
)

CASES = {}

# Cases too long for CI, generated only on request
EXTRA_CASES = set()


def case(seed, extra=False):
    def register(function):
        name = function.__name__.removeprefix("case_")
        CASES[name] = (function, seed)
        if extra:
            EXTRA_CASES.add(name)
        return function

    return register


def spaced_events(scenario, start, count, latency, spacing, channels_per_hit=(1, 3)):
    """Hits on random channels, each accepted after the latency."""
    rng = scenario.rng
    bunch = start
    for _ in range(count):
        channels = rng.sample(range(64), rng.randint(*channels_per_hit))
        scenario.hit(bunch, channels)
        scenario.accept(bunch + latency)
        bunch += spacing
    return bunch


# Cases


@case(seed=1)
def case_smoke(scenario):
    latency = 4
    start = scenario.prologue([("LATENCY", latency)])
    bunch = spaced_events(scenario, start, 5, latency, 1200)
    scenario.accept(bunch, columns=0)
    scenario.hit(bunch + 300, [10, 11])
    scenario.accept(bunch + 300 + latency)
    scenario.epilogue(status=True, stop_run=True)
    return {"frames": 7, "flags": {}, "status": [(30, 0, 0), (32, 0, 0)]}


def latency_case(scenario, latency):
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", 10)])
    bunch = start
    for index in range(8):
        scenario.hit(bunch, scenario.rng.sample(range(64), 2))
        if index % 3 == 1:
            scenario.hit(bunch + 6, [40])
        scenario.accept(bunch + latency)
        bunch += latency + 400
    scenario.accept(bunch + latency, columns=0)
    scenario.epilogue()
    return {"frames": 9, "columns": 8}


@case(seed=2)
def case_latency_1(scenario):
    return latency_case(scenario, 1)


@case(seed=3)
def case_latency_128(scenario):
    return latency_case(scenario, 128)


@case(seed=4)
def case_latency_255(scenario):
    return latency_case(scenario, 255)


@case(seed=5)
def case_window_3(scenario):
    latency = 10
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("WINDOW", 3), ("RESOLUTION", 10)])
    bunch = start
    for index in range(5):
        channels = scenario.rng.sample(range(64), 8)
        for offset in range(4):
            scenario.hit(bunch + offset, channels[2 * offset : 2 * offset + 2])
        scenario.accept(bunch + 3 + latency, columns=4)
        bunch += 1500
    # Three of the four bunches hit
    scenario.hit(bunch, [1])
    scenario.hit(bunch + 2, [2])
    scenario.hit(bunch + 3, [3])
    scenario.accept(bunch + 3 + latency, columns=3)
    scenario.epilogue()
    return {"frames": 6, "columns": 23}


@case(seed=6)
def case_overlap(scenario):
    latency = 8
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("WINDOW", 2), ("RESOLUTION", 10)])
    bunch = start
    for _ in range(3):
        for offset in range(5):
            scenario.hit(bunch + offset, [offset * 3, offset * 3 + 1])
        # Windows [t, t+2], [t+1, t+3] and [t+2, t+4]: each column goes to the earliest accept
        scenario.accept(bunch + 2 + latency, columns=3)
        scenario.accept(bunch + 3 + latency, columns=1)
        scenario.accept(bunch + 4 + latency, columns=1)
        bunch += 2000
    scenario.epilogue()
    return {"frames": 9, "columns": 15, "ncols": [3, 1, 1] * 3}


@case(seed=7)
def case_bcid_wrap(scenario):
    latency = 20
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("WINDOW", 3), ("RESOLUTION", 10), ("BC0_OFFSET", 4000)])
    writer = scenario.writer

    # BC0 with offset 4000: the BCID wraps 96 bunches later
    bc0 = start + 100
    writer.command(bc0, "BC0")
    wrap = bc0 + 96
    for offset, channel in zip(range(-2, 2), (4, 5, 6, 7)):
        scenario.hit(wrap + offset, [channel])
    scenario.accept(wrap + 1 + latency, columns=4)

    # Target before the wrap, accept after it
    scenario.hit(wrap + 4096 - 5, [12, 13])
    scenario.accept(wrap + 4096 - 5 + latency, columns=1)

    # ACCEPT_BC0 between target and accept of the next event
    base = wrap + 2 * 4096 + 200
    scenario.hit(base, [20])
    writer.command(base + 10, "BC0")
    scenario.accept(base + latency, columns=1)
    scenario.hit(base + 400, [21])
    scenario.accept(base + 400 + latency, columns=1, name="ACCEPT_BC0")
    scenario.epilogue()
    return {"frames": 4, "columns": 7}


@case(seed=8)
def case_resync_latency(scenario):
    latency = 100
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("WINDOW", 1), ("RESOLUTION", 10), ("BC0_OFFSET", 0x123)])
    writer = scenario.writer
    bunch = start
    for index in range(4):
        scenario.hit(bunch, [index, index + 8])
        scenario.hit(bunch + 1, [index + 16])
        writer.command(bunch + 30 + 10 * index, "RESYNC")
        scenario.accept(bunch + 1 + latency, columns=2)
        bunch += 1500
    scenario.epilogue()
    return {"frames": 4, "columns": 8}


@case(seed=9)
def case_veto(scenario):
    latency = 6
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("WINDOW", 1), ("RESOLUTION", 10)])
    writer = scenario.writer
    bunch = start
    for index in range(4):
        # Veto in bunch b + 1 erases the column of b, not the new hit of b + 1
        scenario.hit(bunch, [3])
        scenario.hit(bunch + 1, [5])
        writer.veto(bunch + 1)
        scenario.accept(bunch + 1 + latency, columns=1)
        bunch += 600
    # A veto alone, after a hit whose next bunch has none
    scenario.hit(bunch, [8])
    writer.veto(bunch + 1)
    scenario.accept(bunch + latency, columns=0)
    scenario.epilogue()
    return {"frames": 5, "columns": 4, "counters": {"CNT_VETO": 5}}


@case(seed=10)
def case_blind(scenario):
    latency = 20
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("WINDOW", 3), ("DEPTH", 4), ("RESOLUTION", 10)])
    bunch = start
    for repeat in range(2):
        # Six hit bunches in a row with four columns: the last two are blind
        for offset in range(6):
            scenario.hit(bunch + offset, [10 + (offset % 2)])
        scenario.accept(bunch + 1 + latency, columns=2)
        scenario.accept(bunch + 5 + latency, columns=2)
        bunch += 1500
    scenario.hit(bunch, [30])
    scenario.accept(bunch + latency, columns=1)
    scenario.epilogue(status=True)
    return {
        "frames": 5,
        "columns": 9,
        "counters": {"CNT_BLIND": 4},
        "flag_count": {"data_lost": 2},
        "status": [(2, 0, 0)],
    }


@case(seed=11)
def case_overflow(scenario):
    latency = 4
    scenario.resolution = 8
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", 8)], mode="lossy")
    writer = scenario.writer
    writer.throttle(start, 1)
    bunch = start + 10
    for _ in range(12):
        scenario.hit(bunch, [scenario.rng.randrange(64)])
        scenario.accept(bunch + latency)
        bunch += 150
    for _ in range(40):
        scenario.accept(bunch, columns=0)
        bunch += 3

    # Read the status with the queue held full and five matched columns waiting for derandomizer room
    stop = scenario.status_read(bunch + 500)

    # A RESYNC puts its CONFIG entry into the slot kept for it
    writer.command(stop + 100, "RESYNC")
    stop = scenario.status_read(stop + 700)
    writer.throttle(stop + 200, 0)
    scenario.last_activity = stop + 200
    scenario.epilogue(status=True)
    return {
        "frames": 52,
        "lossy": True,
        "estimate_overflow": True,
        "status": [(25, 15, 0), (25, 16, 0), (30, 0, 0)],
    }


@case(seed=115)
def case_overflow_drain(scenario):
    latency = 4
    scenario.resolution = 8
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", 8)], mode="lossy")
    rng = scenario.rng
    writer = scenario.writer
    stop = start + 3000

    # Accepts faster than 8-bit columns convert, most of them with one hit, and now and then a dropped IDLE
    # that puts cmd_error on the next event
    target = start + 10
    accepts = 0
    dropped = 0
    while target + latency < stop:
        if rng.random() < 0.7:
            scenario.hit(target, [rng.randrange(64)])
        scenario.accept(target + latency, columns=0)
        accepts += 1
        spacing = rng.randint(4, 20)
        if rng.random() < 0.15 and target + spacing + latency < stop:
            writer.command(target + latency + 2, "IDLE", flips=(0, 5))
            dropped += 1
        target += spacing

    # Short throttle bursts
    bunch = start + rng.randint(100, 400)
    while bunch < stop:
        length = rng.randint(10, 40)
        writer.throttle(bunch, 1)
        writer.throttle(bunch + length, 0)
        bunch += length + rng.randint(150, 500)

    scenario.epilogue()
    return {
        "frames": accepts,
        "lossy": True,
        "estimate_overflow": True,
        "flag_count": {"overflow": 0, "bcid_unknown": 0, "cmd_error": dropped},
    }


@case(seed=12)
def case_fcmd_errors(scenario):
    latency = 5
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", 10)])
    writer = scenario.writer
    bunch = start

    # Accepts with one bit flipped, each position once
    for bit in range(8):
        scenario.hit(bunch, [bit])
        scenario.accept(bunch + latency, flips=(bit,))
        bunch += 400

    # A BC0 with one error, a reserved command and a double error on IDLE
    writer.command(bunch, "BC0", flips=(3,))
    writer.command(bunch + 50, 9)
    writer.command(bunch + 100, "IDLE", flips=(0, 5))
    scenario.hit(bunch + 200, [20])
    scenario.accept(bunch + 200 + latency)
    bunch += 600

    # A double error on an accept drops it; the next event carries cmd_error
    scenario.hit(bunch, [21])
    scenario.accept(bunch + latency, columns=0, flips=(1, 6))
    scenario.hit(bunch + 300, [22])
    scenario.accept(bunch + 300 + latency)
    scenario.epilogue()
    return {
        "frames": 10,
        "counters": {"CNT_FCMD_SEC": 9, "CNT_FCMD_DED": 2},
        "flag_count": {"cmd_error": 2},
    }


# Bunches from the STOP of a bunch soft reset to a double error in its handshake. A double error from 17 on
# reaches gr_l1m after its release, so the last offsets here arrive while it is held in reset.
HANDSHAKE_ERROR_OFFSETS = (5, 11, 12, 13, 14, 15, 16)


@case(seed=114)
def case_fcmd_error_sreset(scenario):
    latency = 3
    resolution = 8
    scenario.resolution = resolution
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution)])
    writer = scenario.writer

    # Event 0, sent long before the first reset
    scenario.hit(start, [scenario.rng.randrange(64)])
    scenario.accept(start + latency)
    bunch = start + 200

    # A dropped accept before the write of each reset, then inside the handshake of a bunch soft reset
    plans = [(bits, None) for bits in (1, 3, 2)] + [(1, offset) for offset in HANDSHAKE_ERROR_OFFSETS]
    for bits, offset in plans:
        stop = bunch + 50 + i2c_write_stop(1)
        if offset is None:
            scenario.accept(bunch, columns=0, flips=(1, 6))
        else:
            writer.command(stop + offset, "ACCEPT", flips=(2, 4))
        tight_soft_reset(scenario, bunch + 50, bits)

        # Nothing accepted until the latest end of the handshake
        first = stop + STOP_DETECT_BUNCHES + HANDSHAKE_BUNCHES + 20
        scenario.hit(first, [scenario.rng.randrange(64)])
        scenario.accept(first + latency)
        bunch = first + 200
    scenario.epilogue()
    flagged = list(range(1, len(plans) + 1))
    return {
        "frames": len(plans) + 1,
        "columns": len(plans) + 1,
        "counters": {"CNT_FCMD_DED": len(plans)},
        "flag_events": {"cmd_error": flagged, "soft_reset": flagged},
    }


@case(seed=13)
def case_cmp_errors(scenario):
    latency = 5
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("WINDOW", 1), ("RESOLUTION", 10)])
    writer = scenario.writer
    bunch = start
    never = (5000.0, 0.5)
    stuck = (-1.0, 0.5)
    plans = [
        ("timeout", [(7, never, 800)]),
        ("stuck", [(9, 900, stuck)]),
        ("both", [(7, never, 700), (9, 1500, stuck)]),
        ("normal", [(11, 1200, 700)]),
    ]
    for _name, channels in plans:
        for channel, charge, time in channels:
            writer.pulse(bunch, channel)
            writer.amem(bunch, channel, charge, time)
        scenario.last_activity = bunch
        scenario.accept(bunch + latency)
        bunch += 800

    # Two faulty columns in one event count twice, and several faulty channels of a column once
    columns = [
        [(7, never, 800), (8, 900, stuck)],
        [(12, 1100, never), (9, stuck, 700), (13, stuck, 1300)],
    ]
    for offset, channels in enumerate(columns):
        for channel, charge, time in channels:
            writer.pulse(bunch + offset, channel)
            writer.amem(bunch + offset, channel, charge, time)
    scenario.accept(bunch + 1 + latency, columns=2)
    bunch += 800

    # Stuck on a channel without a hit, in the default values of later captures
    writer.amdef(bunch - 10, 30, (-1.0, 0.5), 2000)
    scenario.hit(bunch, [31])
    scenario.accept(bunch + latency)
    writer.amdef(bunch + 100, 30, 950, 2000)

    # A masked channel is neither waited for nor counted, and a channel cut by truncation still counts
    stop = writer.write(bunch + 300, "CH_MASK", 1 << 20)
    stop = writer.write(stop + 20, "TRUNC_LIMIT", 10)
    writer.command(stop + 100, "RESYNC")
    bunch = stop + 300
    writer.pulse(bunch, 21)
    writer.amem(bunch, 20, never, never)
    writer.amem(bunch, 21, 1000, 600)
    scenario.accept(bunch + latency)
    bunch += 800
    writer.pulse(bunch, 2)
    writer.amem(bunch, 2, 1000, 600)
    writer.amem(bunch, 60, never, 900)
    scenario.accept(bunch + latency)
    scenario.last_activity = bunch + latency
    scenario.epilogue()
    return {
        "frames": 8,
        "columns": 9,
        "counters": {"CNT_CONV_TIMEOUT": 5, "CNT_CONV_STUCK": 5, "CNT_TRUNCATED": 2},
        "flag_count": {"conv_timeout": 4, "conv_stuck": 4},
    }


@case(seed=14)
def case_resolution(scenario):
    latency = 8
    scenario.resolution = 12
    start = scenario.prologue([("LATENCY", latency)])
    writer = scenario.writer
    bunch = spaced_events(scenario, start, 3, latency, 1200)

    # Written now, used from the next RESYNC on
    stop = writer.write(bunch, "RESOLUTION", 8)
    bunch = spaced_events(scenario, stop + 100, 2, latency, 1200)
    writer.command(bunch, "RESYNC")
    bunch = spaced_events(scenario, bunch + 100, 3, latency, 400)
    stop = writer.write(bunch, "RESOLUTION", 10)
    writer.command(stop + 100, "RESYNC")
    bunch = spaced_events(scenario, stop + 200, 3, latency, 400)

    # Changes in flight: the events before each RESYNC are still queued or converting after it
    expected = [12] * 5 + [8] * 3 + [10] * 3
    for old, new in ((10, 12), (12, 8), (8, 10)):
        stop = writer.write(bunch + 500, "RESOLUTION", new)
        bunch = spaced_events(scenario, stop + 100, 3, latency, 30)
        writer.command(bunch - 20, "RESYNC")
        bunch = spaced_events(scenario, bunch, 3, latency, 30)
        bunch += 3 * column_bunches(old)
        expected += [old] * 3 + [new] * 3
    scenario.epilogue(resolution=12)
    return {"frames": 29, "resolutions": expected}


@case(seed=15)
def case_truncation(scenario):
    latency = 10
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("WINDOW", 3), ("RESOLUTION", 10), ("TRUNC_LIMIT", 100)])
    writer = scenario.writer

    def burst(bunch, count):
        for offset in range(count):
            scenario.hit(bunch + offset, [offset * 2 + 1])
        scenario.accept(bunch + 3 + latency, columns=count)

    # Limit 100: one column fits, two and four do not
    burst(start, 1)
    burst(start + 600, 2)
    burst(start + 1400, 4)

    # Limit 70: the second column word is kept with no channel word
    stop = writer.write(start + 3000, "TRUNC_LIMIT", 70)
    writer.command(stop + 100, "RESYNC")
    burst(stop + 300, 2)

    # Limit 2 is clamped to 4: header, end of event and CRC only
    stop = writer.write(stop + 1500, "TRUNC_LIMIT", 2)
    writer.command(stop + 100, "RESYNC")
    burst(stop + 300, 3)
    scenario.epilogue()
    return {"frames": 5, "flag_count": {"truncated": 4}, "counters": {"CNT_TRUNCATED": 4}}


@case(seed=16)
def case_suppression(scenario):
    latency = 6
    resolution = 10
    scenario.resolution = resolution
    tag = resolution - 8

    # Pedestal entries of channels 0 to 2, low and high gain; channel 2 high gain is stale
    levels = {(0, 0): 400, (0, 1): 600, (0, 2): 800, (1, 0): 1000, (1, 1): 1200, (1, 2): 1400}
    table = []
    for (gain, channel), ped in levels.items():
        thr = 16 * (ped + 100)
        entry_tag = 4 if (gain, channel) == (1, 2) else tag
        table.append((gain, channel, ped_entry(ped=16 * ped, rms=16 * 8, thr=thr, nsig=12, res_tag=entry_tag)))
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution)], pedestal=table)
    writer = scenario.writer

    def phase(bunch, gains):
        # Per channel one value well below and one well above the threshold
        for index, gain in enumerate(gains):
            writer.gain(bunch, gain)
            charges = []
            for channel in range(3):
                channel_gain = (gain >> channel) & 1
                ped = levels[(channel_gain, channel)]
                charges.append(ped + 40 if index % 2 == 0 else ped + 400)
            for channel, charge in enumerate(charges):
                thr = 16 * (levels[((gain >> channel) & 1, channel)] + 100)
                if abs(16 * code_at(charge, resolution) - thr) < 16 * 2 * (1 << (12 - resolution)):
                    raise ValueError(f"charge {charge} of channel {channel} within two LSB of its threshold")
            scenario.hit(bunch, [0, 1, 2], charges=charges)
            scenario.accept(bunch + latency)
            bunch += 400
        writer.gain(bunch, 0)
        return bunch

    gains = [0b000, 0b000, 0b111, 0b111, 0b101, 0b010]
    settings = [0b0101, 0b1010, 0b1111, 0b0011, 0b1100, 0b0000]
    bunch = start
    for setting in settings:
        stop = writer.write(bunch, "PED_CTRL", setting)
        writer.command(stop + 100, "RESYNC")
        bunch = phase(stop + 300, gains)

    # Both columns of one event drain the stale entry, so the counter takes two
    stop = writer.write(bunch, "WINDOW", 2)
    stop = writer.write(stop + 20, "PED_CTRL", 0b0010)
    writer.command(stop + 100, "RESYNC")
    bunch = stop + 300
    writer.gain(bunch, 0b100)
    scenario.hit(bunch, [2], charges=[levels[(1, 2)] + 400])
    scenario.hit(bunch + 2, [0, 2], charges=[levels[(0, 0)] + 400, levels[(1, 2)] + 200])
    writer.gain(bunch + 3, 0)
    scenario.accept(bunch + 2 + latency, columns=2)
    scenario.epilogue()
    return {"frames": 37, "columns": 38, "counters": {"CNT_PED_STALE": 14}, "flag_count": {"ped_stale": 13}}


@case(seed=19)
def case_trigger(scenario):
    latency = 6
    scenario.resolution = 10
    mask = (1 << 7) | (1 << 40)
    start = scenario.prologue(
        [("LATENCY", latency), ("RESOLUTION", 10), ("TRIG_CTRL", 0b011), ("CH_MASK", mask)]
    )
    writer = scenario.writer
    bunch = start

    # Validation windows span a bunch either side, so either sampling edge sees them

    # External trigger: a hit on every channel not masked
    writer.ext(bunch)
    writer.valid(bunch - 1, 1)
    writer.valid(bunch + 2, 0)
    scenario.accept(bunch + latency)
    bunch += 400

    # Validation low drops the hits of its bunch
    scenario.hit(bunch, [3, 4])
    scenario.accept(bunch + latency, columns=0)
    bunch += 400

    # Validation high keeps them; the masked channel neither hits nor is written
    writer.valid(bunch - 1, 1)
    scenario.hit(bunch, [5, 7])
    writer.valid(bunch + 2, 0)
    scenario.accept(bunch + latency)
    bunch += 400

    # A hit on a masked channel alone opens no column
    writer.valid(bunch - 1, 1)
    scenario.hit(bunch, [40])
    writer.valid(bunch + 2, 0)
    scenario.accept(bunch + latency, columns=0)
    scenario.epilogue()
    return {"frames": 4, "columns": 2, "hit_counts": [62, 0, 1, 0], "words": [4 + 63, 4, 4 + 63, 4]}


def soft_reset_case(scenario, bits):
    latency = 10
    scenario.resolution = 10
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", 10)])
    writer = scenario.writer
    bunch = spaced_events(scenario, start, 4, latency, 500)

    # Hits keep coming up to the write; no accept is in flight
    quiet = bunch + 4 * column_bunches(10) + 500
    for offset in range(0, 40, 4):
        scenario.hit(quiet - 40 + offset, [50])
    stop = writer.write(quiet, "SOFT_RESET", bits)
    bunch = spaced_events(scenario, stop + 200, 4, latency, 500)
    scenario.epilogue()
    return {"frames": 8, "flag_events": {"soft_reset": [4]}}


@case(seed=17)
def case_sreset_bunch(scenario):
    return soft_reset_case(scenario, 1)


@case(seed=18)
def case_sreset_core(scenario):
    return soft_reset_case(scenario, 2)


# Pedestal statistics


def stats_control(k, gain, start=False, abort=False):
    return k | gain << 4 | int(start) << 8 | int(abort) << 9


def stats_events(scenario, start, count, latency, resolution, means, sigmas, spacing, gains=None):
    """Events of one column whose every channel stores a code drawn around its mean; returns the codes."""
    rng = numpy.random.default_rng(scenario.rng.randrange(1 << 30))
    writer = scenario.writer
    top = (1 << resolution) - 3
    shift = 12 - resolution
    codes = []
    bunch = start
    for index in range(count):
        gain = gains(index) if gains else 0
        if gain:
            writer.gain(bunch, gain)
            writer.gain(bunch + 1, 0)
        draw = numpy.clip(numpy.rint(rng.normal(means, sigmas)), 0, top).astype(int)
        for channel in range(CHANNELS):
            writer.amem(bunch, channel, exact_value(int(draw[channel]), resolution), 1000 + 16 * channel)
        writer.pulse(bunch, (5 * index) % CHANNELS)
        scenario.accept(bunch + latency)
        scenario.last_activity = max(scenario.last_activity, bunch + latency)
        codes.append([int(code) << shift for code in draw])
        bunch += spacing
    return bunch, codes


def bucket(codes, channel, gains=None, gain=0, k=4):
    """First 2^K samples of one channel for the run's gain, or fewer."""
    samples = []
    for index, event in enumerate(codes):
        event_gain = (gains(index) >> channel) & 1 if gains else 0
        if event_gain == gain and len(samples) < 1 << k:
            samples.append(event[channel])
    return samples


def wait_quiet(scenario, bunch, resolution, columns):
    """Move the cursor past the conversion of the last columns and the finalization."""
    scenario.cursor = max(scenario.cursor, bunch + 200 + columns * column_bunches(resolution) + 600)
    scenario.columns = 0
    scenario.last_activity = scenario.cursor


@case(seed=20)
def case_ped_stats(scenario):
    latency = 6
    resolution = 10
    k = 4
    scenario.resolution = resolution
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution)])
    enabled = (1 << 60) - 1
    means = numpy.array([60.0 + 12 * channel for channel in range(CHANNELS)])
    sigmas = numpy.array([1.0 + (channel % 8) for channel in range(CHANNELS)])

    # Mask and start, then two more events than the run needs
    scenario.cursor = start
    scenario.indirect_write_at(TARGET_STATS, 1, enabled)
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, 0, start=True))
    events = (1 << k) + 2
    bunch, codes = stats_events(scenario, scenario.cursor, events, latency, resolution, means, sigmas, 300)
    wait_quiet(scenario, bunch, resolution, events)

    # Status, unfilled buckets, two measured entries, one channel outside the mask, core counters
    scenario.indirect_read(TARGET_STATS, 0)
    scenario.indirect_read(TARGET_STATS, 2)
    for channel in (0, 59, 60):
        scenario.indirect_read(TARGET_PED, channel)
    scenario.indirect_read(TARGET_COUNTERS, 0)
    scenario.indirect_read(TARGET_COUNTERS, 3)

    # Suppress and subtract low gain with the measured thresholds
    entries = {}
    for channel in range(CHANNELS):
        if (enabled >> channel) & 1:
            entries[channel] = pedestal_finalize(bucket(codes, channel, k=k), k)
    writer = scenario.writer
    stop = writer.write(scenario.cursor, "PED_CTRL", 0b0101)
    writer.command(stop + 100, "RESYNC")
    bunch = stop + 300
    margin = 16 * 2 * (1 << (12 - resolution))
    for index in range(4):
        for channel in range(CHANNELS):
            thr = entries[channel]["thr"] if channel in entries else 0
            if (channel + index) % 2 and thr > 2 * margin:
                code = (thr - margin) // 16 >> (12 - resolution)
            else:
                code = (thr + margin) // 16 + 1 >> (12 - resolution)
                code += 1
            if abs(16 * (code << (12 - resolution)) - thr) < margin:
                raise ValueError(f"charge of channel {channel} within two LSB of its threshold")
            writer.amem(bunch, channel, exact_value(code, resolution), 900 + 16 * channel)
        writer.pulse(bunch, 3 + 7 * index)
        scenario.accept(bunch + latency)
        bunch += 400
    scenario.epilogue()
    return {
        "frames": events + 4,
        "stats": {"k": k, "gain": 0, "filled": {channel: bucket(codes, channel, k=k) for channel in entries}},
        "table": {60: PED_RESET},
        "finalized": [(False, False)],
    }


@case(seed=21)
def case_stats_abort(scenario):
    latency = 6
    resolution = 10
    k = 4
    scenario.resolution = resolution
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution)])
    means = numpy.array([80.0 + 10 * channel for channel in range(CHANNELS)])
    sigmas = numpy.array([2.0 + (channel % 5) for channel in range(CHANNELS)])
    upper = ((1 << 32) - 1) << 32

    # Channels 32 to 63 read high gain in half of the events, so their low-gain buckets stay half full
    def gains(index):
        return upper if index < 8 else 0

    scenario.cursor = start
    scenario.indirect_write_at(TARGET_STATS, 1, (1 << CHANNELS) - 1)
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, 0, start=True))
    events = 1 << k
    bunch, codes = stats_events(scenario, scenario.cursor, events, latency, resolution, means, sigmas, 300, gains)
    wait_quiet(scenario, bunch, resolution, events)

    # A new resolution at the next RESYNC aborts the run
    writer = scenario.writer
    stop = writer.write(scenario.cursor, "RESOLUTION", 8)
    writer.command(stop + 100, "RESYNC")
    scenario.cursor = stop + 300
    scenario.indirect_read(TARGET_STATS, 0)
    scenario.indirect_read(TARGET_STATS, 2)
    scenario.indirect_read(TARGET_PED, 0)
    scenario.indirect_read(TARGET_PED, 40)

    # A high-gain run stopped by the abort bit with no bucket full
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, 1, start=True))
    scenario.resolution = 8
    bunch, _ = stats_events(scenario, scenario.cursor, 3, latency, 8, means / 4, sigmas / 4, 200,
                            lambda index: (1 << CHANNELS) - 1)
    wait_quiet(scenario, bunch, 8, 3)
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, 1, abort=True))
    scenario.indirect_read(TARGET_STATS, 0)
    scenario.indirect_read(TARGET_STATS, 2)
    scenario.epilogue()
    filled = {channel: bucket(codes, channel, gains, 0, k) for channel in range(32)}
    return {
        "frames": events + 3,
        "stats": {"k": k, "gain": 0, "filled": filled},
        "table": {40: PED_RESET, CHANNELS + 5: PED_RESET},
        "finalized": [(True, True), (True, False)],
    }


@case(seed=22)
def case_stats_table_write(scenario):
    latency = 6
    resolution = 10
    k = 4
    scenario.resolution = resolution
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution)])
    means = numpy.array([300.0 + 5 * channel for channel in range(CHANNELS)])
    sigmas = numpy.array([3.0] * CHANNELS)
    high = (1 << CHANNELS) - 1

    scenario.cursor = start
    scenario.indirect_write_at(TARGET_STATS, 1, 0xFF)
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, 1, start=True))
    bunch, first = stats_events(scenario, scenario.cursor, 8, latency, resolution, means, sigmas, 300,
                                lambda index: high)

    # Entries written in the run: channel 2 is in the mask and keeps only its nsig and reserved bits
    written = {
        CHANNELS + 2: ped_entry(ped=123, rms=4, thr=5, nsig=20, res_tag=7) | 0x5A << 53,
        CHANNELS + 9: ped_entry(ped=4000, rms=80, thr=4321, nsig=6, res_tag=3),
    }
    scenario.cursor = bunch + 8 * column_bunches(resolution)
    for index, entry in written.items():
        scenario.indirect_write_at(TARGET_PED, index, entry)
    bunch, second = stats_events(scenario, scenario.cursor, 9, latency, resolution, means, sigmas, 300,
                                 lambda index: high)
    wait_quiet(scenario, bunch, resolution, 9)
    codes = first + second
    scenario.indirect_read(TARGET_PED, CHANNELS + 2)
    scenario.indirect_read(TARGET_PED, CHANNELS + 9)
    scenario.indirect_read(TARGET_STATS, 0)

    # An unknown target answers ERROR and leaves IND_DATA as it was
    scenario.indirect_read(5, 0)
    scenario.epilogue()
    filled = {channel: bucket(codes, channel, lambda index: high, 1, k) for channel in range(8)}
    return {
        "frames": 17,
        "stats": {"k": k, "gain": 1, "filled": filled, "nsig": {2: 20}},
        "table": {CHANNELS + 9: written[CHANNELS + 9]},
        "finalized": [(False, False)],
    }


@case(seed=23, extra=True)
def case_stats_k10(scenario):
    latency = 6
    resolution = 12
    k = 10
    scenario.resolution = resolution
    start = scenario.prologue([("LATENCY", latency)])
    rng = numpy.random.default_rng(20_251_221)
    means = rng.uniform(300.0, 3700.0, CHANNELS)
    sigmas = 0.5 * numpy.power(40.0, numpy.arange(CHANNELS) / (CHANNELS - 1))

    scenario.cursor = start
    scenario.indirect_write_at(TARGET_STATS, 1, (1 << CHANNELS) - 1)
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, 0, start=True))
    events = 1 << k
    bunch, codes = stats_events(scenario, scenario.cursor, events, latency, resolution, means, sigmas,
                                column_bunches(resolution))
    wait_quiet(scenario, bunch, resolution, 4)
    scenario.indirect_read(TARGET_STATS, 0)
    scenario.indirect_read(TARGET_STATS, 2)
    for channel in (0, 21, 42, 63):
        scenario.indirect_read(TARGET_PED, channel)
    scenario.epilogue()
    return {
        "frames": events,
        "stats": {"k": k, "gain": 0, "filled": {channel: bucket(codes, channel, k=k) for channel in range(CHANNELS)}},
        "finalized": [(False, False)],
        "max_bytes": 4 << 20,
    }


# First bunches after a reset


@case(seed=24)
def case_first_bunch(scenario):
    latency = 4
    scenario.resolution = 10
    writer = scenario.writer
    first = RESET_SYNC_BUNCHES

    # The last bunch in reset is ignored, the first one out of it counts
    writer.command(first - 1, "BC0", flips=(2,))
    writer.command(first, "ACCEPT_BC0", flips=(5,))
    writer.pulse(first, 9)
    writer.ext(first)
    scenario.cursor = writer.write(first, "LATENCY", latency) + 100
    start = scenario.prologue([("RESOLUTION", 10)])
    bunch = spaced_events(scenario, start, 3, latency, 600)
    scenario.accept(bunch, columns=0)
    scenario.epilogue()
    return {"frames": 4, "columns": 3, "counters": {"CNT_FCMD_SEC": 1}, "orbit": 2}


def first_after_soft_reset(scenario, bits):
    latency = 3
    resolution = 8
    scenario.resolution = resolution
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution)])
    writer = scenario.writer
    bunch = spaced_events(scenario, start, 4, latency, 300)

    # A tight span puts the model's end of the handshake where the specification bounds it
    quiet = bunch + 4 * column_bunches(resolution) + 500
    span = i2c_write_stop(1) + STOP_DETECT_BUNCHES
    writer.write(quiet, "SOFT_RESET", bits, span=span)
    first = quiet + span + HANDSHAKE_BUNCHES + 1

    # Accept, hit and the next I2C START as early as the handshake and the bus allow
    scenario.hit(first, [10])
    scenario.accept(first, columns=0)
    scenario.hit(first + 2, [12])
    scenario.accept(first + latency)
    scenario.accept(first + 2 + latency)
    bus_free = quiet + i2c_write_stop(1) + I2C_BUS_FREE_BUNCHES + 8
    stop = writer.write(bus_free, "RATE_LIMIT", 777)
    bunch = spaced_events(scenario, first + 200, 3, latency, 300)
    scenario.cursor = max(scenario.cursor, stop + 100)
    stop = writer.read(scenario.cursor, "RATE_LIMIT")
    scenario.cursor = stop + 100
    scenario.epilogue()
    return {"frames": 10, "columns": 9, "flag_events": {"soft_reset": [4]}}


@case(seed=25)
def case_first_sreset_bunch(scenario):
    return first_after_soft_reset(scenario, 1)


@case(seed=26)
def case_first_sreset_core(scenario):
    return first_after_soft_reset(scenario, 2)


def tight_soft_reset(scenario, bunch, bits):
    """SOFT_RESET write whose span ends when the chip has seen the STOP at the latest; returns the STOP."""
    span = i2c_write_stop(1) + STOP_DETECT_BUNCHES
    scenario.writer.write(bunch, "SOFT_RESET", bits, span=span)
    return bunch + i2c_write_stop(1)


def accepts_through_soft_reset(scenario, bits, in_flight, ecr_after=None):
    latency = 3
    resolution = 10
    scenario.resolution = resolution
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution)])
    bunch = spaced_events(scenario, start, 4, latency, 400)
    quiet = bunch + 4 * column_bunches(resolution) + 500
    stop = quiet + i2c_write_stop(1)

    # Events still in the core when the reset lands
    for offset in in_flight:
        scenario.hit(stop - offset, scenario.rng.sample(range(64), 3))
        scenario.accept(stop - offset + latency)
    tight_soft_reset(scenario, quiet, bits)

    # An accept in every bunch from just before the STOP to well after the latest end of the handshake, or an
    # ECR in one of them
    last = stop + STOP_DETECT_BUNCHES + HANDSHAKE_BUNCHES + 20
    ecr = None if ecr_after is None else stop + ecr_after
    for bunch in range(stop - 2, last + 1):
        if bunch == ecr:
            scenario.writer.command(bunch, "ECR")
        else:
            scenario.accept(bunch, columns=0)
    spaced_events(scenario, last + 300, 3, latency, 400)
    scenario.epilogue()
    return 4 + len(in_flight) + last - stop + 3 + 3 - (ecr is not None)


@case(seed=27)
def case_sreset_bunch_accepts(scenario):
    frames = accepts_through_soft_reset(scenario, 1, ())
    return {"frames": frames, "columns": 7, "windows": ["bunch"], "flag_count": {"soft_reset": 1}}


@case(seed=28)
def case_sreset_core_accepts(scenario):
    frames = accepts_through_soft_reset(scenario, 2, (240, 120))
    return {"frames": frames, "columns": 9, "windows": ["core"], "flag_count": {"soft_reset": 1}}


@case(seed=33)
def case_sreset_ecr_accepts(scenario):
    frames = accepts_through_soft_reset(scenario, 2, (240, 120), ecr_after=10)
    return {"frames": frames, "columns": 9, "windows": ["core"], "flag_count": {"soft_reset": 1}}


@case(seed=29)
def case_ecr_sreset(scenario):
    latency = 3
    resolution = 8
    scenario.resolution = resolution
    writer = scenario.writer
    start = scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution)])
    bunch = spaced_events(scenario, start, 4, latency, 300)

    # Events 4 and 5, an ECR and events 0 to 2 wait behind the throttle and are lost to a bunch soft reset
    quiet = bunch + 4 * column_bunches(resolution) + 500
    writer.throttle(quiet, 1)
    for offset in (20, 30):
        scenario.accept(quiet + offset, columns=0)
    writer.command(quiet + 40, "ECR")
    for offset in (50, 60, 70):
        scenario.accept(quiet + offset, columns=0)
    stop = tight_soft_reset(scenario, quiet + 100, 1)
    writer.throttle(stop + 40, 0)

    # Event 3 ends the reset below the expected number 4 and adds 3
    scenario.accept(stop + 60, columns=0)
    bunch = spaced_events(scenario, stop + 300, 2, latency, 300)

    # An ECR while nothing is lost: event 0 ends a core soft reset and adds nothing
    quiet = bunch + 2 * column_bunches(resolution) + 500
    writer.command(quiet, "ECR")
    stop = tight_soft_reset(scenario, quiet + 100, 2)
    scenario.accept(stop + 60, columns=0)
    bunch = spaced_events(scenario, stop + 300, 2, latency, 300)

    # An ECR with no soft reset pending adds nothing either
    writer.command(bunch + 500, "ECR")
    scenario.accept(bunch + 600, columns=0)
    scenario.epilogue()
    return {
        "frames": 11,
        "columns": 8,
        "flag_events": {"soft_reset": [4, 7]},
        "counters": {"CNT_SRESET_LOST": 3},
        "removed": 5,
    }


# Checks of each case against its intent


def check(name, expect, ideal, estimate, comparison):
    errors = []
    events = ideal.events
    if "frames" in expect and len(events) != expect["frames"]:
        errors.append(f"{len(events)} frames, expected {expect['frames']}")
    if "columns" in expect:
        columns = sum(len(event.columns) for event in events)
        if columns != expect["columns"]:
            errors.append(f"{columns} columns, expected {expect['columns']}")
    if "ncols" in expect:
        ncols = [len(event.columns) for event in events]
        if ncols != expect["ncols"]:
            errors.append(f"columns per event {ncols}, expected {expect['ncols']}")
    for counter, value in expect.get("counters", {}).items():
        if ideal.counters[counter] != value:
            errors.append(f"{counter} {ideal.counters[counter]}, expected {value}")
    for flag, value in expect.get("flag_count", {}).items():
        seen = sum(1 for event in events if event.flags & FLAG[flag])
        if seen != value:
            errors.append(f"{seen} events with {flag}, expected {value}")
    for flag, indices in expect.get("flag_events", {}).items():
        seen = [index for index, event in enumerate(events) if event.flags & FLAG[flag]]
        if seen != indices:
            errors.append(f"{flag} on events {seen}, expected {indices}")
    if "hit_counts" in expect:
        seen = [(event.words[-2] >> 19) & 0x1FF for event in events]
        if seen != expect["hit_counts"]:
            errors.append(f"hit counts {seen}, expected {expect['hit_counts']}")
    if "words" in expect:
        seen = [len(event.words) for event in events]
        if seen != expect["words"]:
            errors.append(f"frame lengths {seen}, expected {expect['words']}")
    if "resolutions" in expect:
        seen = [event.cfg["res"] for event in events]
        if seen != expect["resolutions"]:
            errors.append(f"resolutions {seen}, expected {expect['resolutions']}")
    if "windows" in expect:
        seen = [window["kind"] for window in ideal.windows if window["events"]]
        if seen != expect["windows"]:
            errors.append(f"soft-reset windows with events {seen}, expected {expect['windows']}")
    if "removed" in expect and len(ideal.removed) != expect["removed"]:
        errors.append(f"{len(ideal.removed)} events lost behind the throttle, expected {expect['removed']}")
    if "orbit" in expect and ideal.orbit != expect["orbit"]:
        errors.append(f"orbit {ideal.orbit}, expected {expect['orbit']}")
    if "status" in expect:
        lossy = ideal.stim.mode == "lossy"
        seen = [
            (value & 0xFF, value >> 8 & 0xFF, value >> 16)
            for _start, address, _count, value, mask in merged_reads(ideal, estimate, lossy)
            if address == REG["FREE_COLUMNS"][0] and mask == 0xFFFFFF
        ]
        if seen != expect["status"]:
            errors.append(f"status reads (free, level, phase) {seen}, expected {expect['status']}")
    errors.extend(check_statistics(expect, ideal))
    if expect.get("lossy"):
        if expect.get("estimate_overflow") and not comparison["overflow"]:
            errors.append("the estimate shows no overflow record")
    elif comparison["same"] + comparison["window"] != len(events):
        errors.append(f"the timing estimate differs from the ideal run ({dict(comparison)}): the case is not robust")
    if ideal.stim.warnings:
        errors.append(f"stimulus warnings: {ideal.stim.warnings[:3]}")
    return errors


def check_statistics(expect, ideal):
    """Compare the finalized entries with NumPy, and the untouched entries with their values."""
    errors = []
    if "finalized" in expect:
        # Each expected end names the abort and the resolution change, and the gain-mode change where it matters
        seen = [entry[1 : 1 + len(wanted)] for entry, wanted in zip(ideal.finalized, expect["finalized"])]
        if len(ideal.finalized) != len(expect["finalized"]) or seen != expect["finalized"]:
            ends = [entry[1:] for entry in ideal.finalized]
            errors.append(f"runs ended as {ends}, expected {expect['finalized']}")
    for index, value in expect.get("table", {}).items():
        if ideal.ped[index] != value:
            errors.append(f"entry {index} is {ideal.ped[index]:016x}, expected {value:016x} unchanged")
    stats = expect.get("stats")
    if not stats:
        return errors
    n = 1 << stats["k"]
    for channel, samples in stats["filled"].items():
        entry = ideal.ped[stats["gain"] * CHANNELS + channel]
        ped, rms, thr = (entry >> 32) & 0xFFFF, (entry >> 16) & 0xFFFF, entry & 0xFFFF
        nsig = (entry >> 48) & 0x1F
        if len(samples) != n:
            errors.append(f"channel {channel}: {len(samples)} samples, expected {n}")
            continue
        mean, std = float(numpy.mean(samples)), float(numpy.std(samples))
        if nsig != stats.get("nsig", {}).get(channel, 12):
            errors.append(f"channel {channel}: nsig {nsig} not kept")
        if abs(ped / 16 - mean) > 1 / 32:
            errors.append(f"channel {channel}: ped {ped / 16:.4f}, NumPy mean {mean:.4f}")
        if abs(rms / 16 - std) > 1 / 16 + (1 / (512 * std) if std else 0):
            errors.append(f"channel {channel}: rms {rms / 16:.4f}, NumPy std {std:.4f}")
        if thr != min(65535, ped + ((nsig * rms) >> 2)):
            errors.append(f"channel {channel}: thr {thr} does not follow ped {ped}, rms {rms} and nsig {nsig}")
    return errors


def main():
    args = parse_case_args("Generate the top-level stimulus cases")

    def generate(name, function, seed):
        expect, (ideal, estimate, comparison), size, size_errors = model_case("gen_cases.py", name, function, seed,
                                                                            args, lossy=True)
        errors = check(name, expect, ideal, estimate, comparison) + size_errors
        status = "PASS" if not errors else "FAIL"
        print(
            f"  {status}  {name:16s} {len(ideal.events):3d} frames  "
            f"{sum(len(event.words) for event in ideal.events):5d} words  end {ideal.stim.end}  {size} bytes"
        )
        return errors

    names = args.case or [name for name in CASES if name not in EXTRA_CASES]
    return run_cases("gen_cases", CASES, names, generate)


if __name__ == "__main__":
    sys.exit(main())
