#!/usr/bin/env python3
# Gustavia-ROC reference model

import argparse
import bisect
import collections
import math
import os
import sys
import zlib

from gr_fine_model import COUNTER_ADDRESS as FINE_COUNTERS, NO_STAMP, FineError, FineModel, write_fine
from gr_sig_model import REG_PASS, SIG_NAMES, SIG_REGISTERS, TABLE_PASS_BUNCHES, SigTimeline, table_image, tp_words_of
from gr_tp_model import SETTINGS_COUNT as TP_SETTINGS, TARGET_TP, TpError, TpModel, parse_tot

BUNCH_NS = 25.0
CORE_PER_BUNCH = 9.6
CHANNELS = 64
COLUMNS = 32
CODE_BITS = 12
TS_MOD = 512
BCID_MOD = 4096
EVNUM_MASK = 0xFFFFFF
MAX_MATCH = 4
AQ_ENTRIES = 15
OVF_DEPTH = 8
DERAND_WORDS = 512
HANDSHAKE_BUNCHES = 12
STATUS_SETTLE_BUNCHES = 500
I2C_BIT_BUNCHES = 100
RESET_SYNC_BUNCHES = 2

# Bunches of the START and STOP conditions of the testbench's master, and the allowance for the chip's
# SCL and SDA synchronizers and spike filter to see a STOP
I2C_START_BUNCHES = 24
I2C_STOP_BUNCHES = 76
STOP_DETECT_BUNCHES = 8

# A frame counts as sent before a soft reset only when the timing estimate ends it this many bunches
# before the STOP of the write
SENT_MARGIN = 200
COUNTER_LIMIT = 0xFFFF


# Fast commands
CMD_IDLE = 0
CMD_BC0 = 1
CMD_ACCEPT = 2
CMD_ACCEPT_BC0 = 3
CMD_CAL_PULSE = 4
CMD_RESYNC = 5
CMD_ECR = 6
CMD_NAMES = {
    "IDLE": CMD_IDLE,
    "BC0": CMD_BC0,
    "ACCEPT": CMD_ACCEPT,
    "ACCEPT_BC0": CMD_ACCEPT_BC0,
    "CAL_PULSE": CMD_CAL_PULSE,
    "RESYNC": CMD_RESYNC,
    "ECR": CMD_ECR,
}

# Header flags, bit index within header 1 bits 19:9
FLAG_BITS = [
    "data_lost",
    "overflow",
    "truncated",
    "cmd_error",
    "conv_timeout",
    "conv_stuck",
    "soft_reset",
    "config_change",
    "ped_stale",
    "bcid_unknown",
    "no_stamp",
]
FLAG = {name: 1 << index for index, name in enumerate(FLAG_BITS)}

# Registers: name, address, bytes, width in bits, reset, access
REGISTERS = [
    ("CHIP_ID", 0x00, 1, 8, 0, "RO"),
    ("BUILD_INFO", 0x01, 1, 8, 0x01, "RO"),
    ("CTRL", 0x02, 1, 3, 0, "RW"),
    ("SOFT_RESET", 0x03, 1, 2, 0, "W1S"),
    ("LATENCY", 0x04, 1, 8, 128, "RW"),
    ("WINDOW", 0x05, 1, 2, 0, "RW"),
    ("DEPTH", 0x06, 1, 6, 32, "RW"),
    ("TRIG_CTRL", 0x07, 1, 3, 0, "RW"),
    ("BC0_OFFSET", 0x08, 2, 12, 0, "RW"),
    ("RATE_WINDOW", 0x0A, 2, 16, 40000, "RW"),
    ("RATE_LIMIT", 0x0C, 2, 16, 1000, "RW"),
    ("AQ_HIGH_WATER", 0x0E, 1, 5, 12, "RW"),
    ("UPLINK_GAP", 0x0F, 1, 8, 1, "RW"),
    ("CH_MASK", 0x10, 8, 64, 0, "RW"),
    ("AUTOMASK", 0x18, 8, 64, 0, "W1C"),
    ("RESOLUTION", 0x20, 1, 4, 12, "RW"),
    ("RAMP_RESET", 0x21, 1, 8, 40, "RW"),
    ("RAMP_SETTLE", 0x22, 1, 8, 40, "RW"),
    ("PED_CTRL", 0x23, 1, 4, 0, "RW"),
    ("TRUNC_LIMIT", 0x24, 2, 9, 511, "RW"),
    ("DERAND_HW", 0x26, 2, 9, 384, "RW"),
    ("FE_SETTLE", 0x28, 2, 16, 10, "RW"),
    ("ADC_SETTLE", 0x2A, 2, 16, 6, "RW"),
    ("HOLD_LIMIT", 0x2C, 2, 16, 20000, "RW"),
    ("TP_CTRL", 0x2E, 2, 14, 0x2800, "RW"),
    ("IND_ADDR", 0x30, 2, 16, 0, "RW"),
    ("IND_DATA", 0x32, 8, 64, 0, "RW"),
    ("IND_CMD", 0x3A, 1, 2, 0, "W1S"),
    ("IND_STATUS", 0x3B, 1, 3, 0, "RO"),
    ("FINE_CTRL", 0x3C, 1, 1, 0, "RW"),
    ("GAIN_CTRL", 0x3E, 2, 16, 0xF000, "RW"),
    ("BCID", 0x40, 2, 12, 0, "RO"),
    ("EVENT_COUNT", 0x42, 3, 24, 0, "RO"),
    ("ORBIT", 0x45, 2, 16, 0, "RO"),
    ("STATUS", 0x47, 1, 6, 0, "RO"),
    ("FREE_COLUMNS", 0x48, 1, 6, 0, "RO"),
    ("AQ_LEVEL", 0x49, 1, 5, 0, "RO"),
    ("TRAIN_PHASE", 0x4A, 1, 3, 0, "RO"),
    ("CNT_FCMD_SEC", 0x50, 2, 16, 0, "WC"),
    ("CNT_FCMD_DED", 0x52, 2, 16, 0, "WC"),
    ("CNT_BLIND", 0x54, 2, 16, 0, "WC"),
    ("CNT_OVERFLOW", 0x56, 2, 16, 0, "WC"),
    ("CNT_VETO", 0x58, 2, 16, 0, "WC"),
    ("CNT_AUTOMASK", 0x5A, 2, 16, 0, "WC"),
    ("CNT_CONV_TIMEOUT", 0x5C, 2, 16, 0, "WC"),
    ("CNT_CONV_STUCK", 0x5E, 2, 16, 0, "WC"),
    ("CNT_TRUNCATED", 0x60, 2, 16, 0, "WC"),
    ("CNT_WRONG_PHASE", 0x62, 2, 16, 0, "WC"),
    ("CNT_SRESET_LOST", 0x64, 2, 16, 0, "WC"),
    ("CNT_FRAMES", 0x66, 4, 32, 0, "WC"),
    ("CNT_PED_STALE", 0x6A, 2, 16, 0, "WC"),
    ("CNT_DROPPED_HITS", 0x6C, 2, 16, 0, "WC"),
    ("CNT_TP_LOST", 0x6E, 2, 16, 0, "WC"),
    ("CNT_TP_MISSING", 0x70, 2, 16, 0, "WC"),
    ("CNT_FINE_BAD_TAPS", 0x72, 2, 16, 0, "WC"),
    ("CNT_FINE_NO_STAMP", 0x74, 2, 16, 0, "WC"),
    ("CNT_FINE_NO_BUNCH", 0x76, 2, 16, 0, "WC"),
    ("CNT_FINE_LOCK_LOSS", 0x78, 2, 16, 0, "WC"),
    ("CNT_GAIN_LOW", 0x7A, 2, 16, 0, "WC"),
    *SIG_REGISTERS,
]
REG = {name: (addr, nbytes, width, reset, access) for name, addr, nbytes, width, reset, access in REGISTERS}
REG_AT = {}
for _name, _addr, _nbytes, _width, _reset, _access in REGISTERS:
    for _offset in range(_nbytes):
        REG_AT[_addr + _offset] = _name
COUNTERS = [name for name, *_rest, access in REGISTERS if access == "WC"]

# Bits of a RW register that read 0 whatever is written
READ_ZERO = {"GAIN_CTRL": 0x000C}

# Gain modes of GAIN_CTRL.MODE, and the gains of a channel word
GAIN_EXTERNAL = 0
GAIN_AUTO = 1
GAIN_HIGH = 2
GAIN_LOW = 3
LOW_GAIN = 0
HIGH_GAIN = 1

# Status registers that follow the queue and the columns, taken from the timing estimate
TIMED_STATUS = ["FREE_COLUMNS", "AQ_LEVEL"]

# Registers compared in a lossy case as well, the signature feature's among them because no lost event touches it
LOSSY_COMPARED = TIMED_STATUS + ["TRAIN_PHASE"] + SIG_NAMES

# Counters of converted columns, by the fault a column shows
COLUMN_FAULT_COUNTERS = {"timeout": "CNT_CONV_TIMEOUT", "stuck": "CNT_CONV_STUCK", "stale": "CNT_PED_STALE"}

# Bunch-domain registers loaded at a phase boundary
SHADOWED = ["LATENCY", "WINDOW", "DEPTH", "TRIG_CTRL", "RATE_WINDOW", "RATE_LIMIT", "AQ_HIGH_WATER", "CH_MASK",
            "TP_CTRL"]

PED_RESET = (7 << 61) | (12 << 48)

# Upsets: copy masks of one or two copies, flips with their index and bit limits, and the shadow bits whose
# double upset the continuous build never uses (FE_SETTLE, ADC_SETTLE and HOLD_LIMIT of the bunch shadows)
UPSET_COPIES = (1, 2, 4, 3, 5, 6)
UPSET_SETTLE_NS = 0.5
FLIP_LIMITS = {"pedflip": (2 * CHANNELS, 64), "tpflip": (TP_SETTINGS, 14), "walkflip": (1, 32), "msgflip": (1, 32)}
SHADOW_TARGETS = ["BX_SHADOW", "CORE_SHADOW", "CTRL_APPLIED", "TP_SHADOW"]
UNUSED_SHADOW_BITS = {"BX_SHADOW": range(48)}

# Latest bunch after the model's time at which an indirect table write and a statistics finalization land
INDIRECT_LATE_BUNCHES = 1000
FINALIZE_LATE_BUNCHES = 3000

# Indirect window
TARGET_PED = 0
TARGET_COUNTERS = 1
TARGET_STATS = 2
CORE_COUNTERS = ["columns", "timeouts", "stuck", "events", "truncated", "stale"]
STATUS_NOT_READY = 2
STATUS_ERROR = 4
STATS_K_MIN = 4
STATS_K_MAX = 10


# Fast command code


def fcmd_encode(data):
    code = [0] * 8
    code[2] = data & 1
    code[4] = (data >> 1) & 1
    code[5] = (data >> 2) & 1
    code[6] = (data >> 3) & 1
    code[0] = code[2] ^ code[4] ^ code[6]
    code[1] = code[2] ^ code[5] ^ code[6]
    code[3] = code[4] ^ code[5] ^ code[6]
    code[7] = sum(code[:7]) & 1
    return sum(bit << index for index, bit in enumerate(code))


def fcmd_decode(code):
    """Return (data, status) with status "ok", "sec" or "ded"; a dropped command decodes as IDLE."""
    bits = [(code >> index) & 1 for index in range(8)]
    s1 = bits[0] ^ bits[2] ^ bits[4] ^ bits[6]
    s2 = bits[1] ^ bits[2] ^ bits[5] ^ bits[6]
    s4 = bits[3] ^ bits[4] ^ bits[5] ^ bits[6]
    syndrome = s1 | (s2 << 1) | (s4 << 2)
    parity = sum(bits) & 1
    status = "ok"
    if parity:
        status = "sec"
        bits[syndrome - 1 if syndrome else 7] ^= 1
    elif syndrome:
        return CMD_IDLE, "ded"
    data = bits[2] | (bits[4] << 1) | (bits[5] << 2) | (bits[6] << 3)
    return data, status


# Frame CRC


def frame_crc(words):
    return zlib.crc32(b"".join(word.to_bytes(4, "big") for word in words)) & 0xFFFFFFFF


# Conversion


def convert(stored, delay, resolution):
    """Code at 12-bit weight and its flag ("", "timeout" or "stuck") for a stored value at 12-bit weight."""
    shift = CODE_BITS - resolution
    full = (1 << resolution) - 1
    if stored < 0:
        return 0, "stuck"
    fire = stored / (1 << shift) + delay
    if fire >= full:
        return full << shift, "timeout"
    return int(math.floor(fire)) << shift, ""


def pick_gain(mode, switch, gain_bit, high, low):
    """Gain, code and charge-run flags of one channel from its conversions, each a (code, flag) pair.

    In EXTERNAL only the sample of the captured gain bit is converted, so the other pair is ignored. In the
    dual modes the timeout is the picked gain's and the stuck flag either gain's.
    """
    if mode == GAIN_EXTERNAL:
        code, flag = high if gain_bit else low
        return gain_bit, code, {flag} - {""}
    if mode == GAIN_AUTO:
        gain = LOW_GAIN if high[1] == "timeout" or high[0] >= switch else HIGH_GAIN
    else:
        gain = HIGH_GAIN if mode == GAIN_HIGH else LOW_GAIN
    code, flag = high if gain == HIGH_GAIN else low
    flags = {"timeout"} if flag == "timeout" else set()
    if "stuck" in (high[1], low[1]):
        flags.add("stuck")
    return gain, code, flags


def column_cycles(codes, resolution, ramp_reset, ramp_settle, channels):
    """Estimated core cycles of one column: two runs, drain and a fixed overhead."""
    total = 0
    for run in codes:
        longest = max(run) if run else 0
        total += ramp_reset + ramp_settle + min(1 << resolution, longest + 4)
    return total + channels + 16


# Pedestal statistics


def pedestal_finalize(samples, k, nsig=12):
    """Integer finalization of one bucket of 2^K charge codes (12-bit weight)."""
    n = 1 << k
    if len(samples) != n:
        raise ValueError(f"bucket needs {n} samples, got {len(samples)}")
    total = sum(samples)
    squares = sum(sample * sample for sample in samples)
    ped = (16 * total + (1 << (k - 1))) >> k
    var = ((n * squares - total * total) * 256) >> (2 * k)
    rms = math.isqrt(var)
    thr = min(65535, ped + ((nsig * rms) >> 2))
    return {"ped": ped, "var": var, "rms": rms, "thr": thr}


def pedestal_reference(samples):
    """NumPy mean and population standard deviation of a sample set, in LSB."""
    import numpy

    values = numpy.asarray(samples, dtype=numpy.float64)
    return float(values.mean()), float(values.std(ddof=0))


def ped_entry(ped=0, rms=0, thr=0, nsig=12, res_tag=7):
    return (res_tag << 61) | (nsig << 48) | (ped << 32) | (rms << 16) | thr


class Statistics:
    """Pedestal statistics run of the indirect window (target 2)."""

    def __init__(self):
        self.k = None
        self.gain = None
        self.mask = None
        self.busy = False
        self.done = False
        self.aborted = False
        self.resolution_abort = False
        self.mode_abort = False
        self.unfilled = 0
        self.run_k = STATS_K_MIN
        self.run_gain = 0
        self.run_mask = 0
        self.run_res = 12
        self.counts = [0] * CHANNELS
        self.sums = [0] * CHANNELS
        self.squares = [0] * CHANNELS
        self.samples = [[] for _ in range(CHANNELS)]

    def control(self):
        """Control and status word and the mask of its bits known to the model."""
        value = int(self.busy) | int(self.done) << 1 | int(self.aborted) << 2 | int(self.resolution_abort) << 3
        value |= int(self.mode_abort) << 9
        known = (0xD if self.aborted else 0xF) | 1 << 9
        if self.k is not None:
            value |= self.k << 4
            known |= 0xF << 4
        if self.gain is not None:
            value |= self.gain << 8
            known |= 1 << 8
        return value, known

    def start(self, resolution):
        self.busy = True
        self.done = False
        self.aborted = False
        self.resolution_abort = False
        self.mode_abort = False
        self.unfilled = 0
        self.run_k = self.k if self.k is not None else STATS_K_MIN
        self.run_gain = self.gain or 0
        self.run_mask = self.mask or 0
        self.run_res = resolution
        self.counts = [0] * CHANNELS
        self.sums = [0] * CHANNELS
        self.squares = [0] * CHANNELS
        self.samples = [[] for _ in range(CHANNELS)]

    def enabled(self, channel):
        return (self.run_mask >> channel) & 1

    def add(self, channel, gain, code, other=None):
        """Take a drained channel's code; a dual mode gives the other gain's code as well."""
        if not self.busy or not self.enabled(channel):
            return
        if gain != self.run_gain:
            if other is None:
                return
            code = other
        if self.counts[channel] >= 1 << self.run_k:
            return
        self.counts[channel] += 1
        self.sums[channel] += code
        self.squares[channel] += code * code
        self.samples[channel].append(code)

    def full(self, channel):
        return self.counts[channel] == 1 << self.run_k

    def complete(self):
        return all(self.full(channel) for channel in range(CHANNELS) if self.enabled(channel))

    def finish(self, table, aborted=False, resolution=False, mode=False):
        """Finalize every full bucket into the table and end the run."""
        k = self.run_k
        for channel in range(CHANNELS):
            if not self.enabled(channel):
                continue
            if not self.full(channel):
                self.unfilled |= 1 << channel
                continue
            index = self.run_gain * CHANNELS + channel
            nsig = (table[index] >> 48) & 0x1F
            fields = pedestal_finalize(self.samples[channel], k, nsig)
            keep = table[index] & (0xFF << 53 | 0x1F << 48)
            table[index] = keep | ped_entry(fields["ped"], fields["rms"], fields["thr"], 0, self.run_res - 8)
        self.busy = False
        self.done = True
        self.aborted = aborted
        self.resolution_abort = resolution
        self.mode_abort = mode


# Stimulus


class StimulusError(Exception):
    pass


def picoseconds(text):
    """A time field in ns as ps, which the interpolator model needs whole."""
    value = float(text) * 1000.0
    rounded = int(round(value))
    return rounded if abs(value - rounded) < 1e-6 else value


def i2c_write_span(nbytes):
    return I2C_BIT_BUNCHES * (9 * (nbytes + 2) + 4)


def i2c_read_span(nbytes):
    return I2C_BIT_BUNCHES * (9 * (nbytes + 3) + 6)


def i2c_write_stop(nbytes):
    """Bunches from the start of a write to its STOP on the bus."""
    return I2C_START_BUNCHES + 9 * I2C_BIT_BUNCHES * (nbytes + 2) + I2C_STOP_BUNCHES


class Stimulus:
    def __init__(self):
        self.build = "cont"
        self.mode = "exact"
        self.fcmd = {}
        self.samples = collections.defaultdict(int)
        self.ext = set()
        self.gain = {}
        self.valid = {}
        self.veto = set()
        self.throttle = {}
        self.amdef = collections.defaultdict(list)
        self.amem = collections.defaultdict(dict)
        self.writes = []
        self.reads = []
        self.end = None
        self.drain = 0
        self.warnings = []
        self.tp_pulses = []
        self.tp_last_fall = {}
        self.fine_clocks = None
        self.fine_pulses = []
        self.fine_tots = []
        self.fine_lock = []
        self.fine_reference_flips = {}
        self.fine_skews = []
        self.fine_taps = None
        self.fine = None
        self.upsets = []
        self.flips = []
        self.deposits = []

    def add_pulse(self, bunch, offset, width, channel, line_number):
        start = bunch * BUNCH_NS + offset
        stop = start + width
        if width < 1.0:
            self.warnings.append(f"line {line_number}: pulse shorter than 1 ns")
        for edge in (start, stop):
            phase = edge % BUNCH_NS
            if phase < 1.0 or phase > BUNCH_NS - 1.0:
                self.warnings.append(f"line {line_number}: pulse edge within 1 ns of a bunch edge")
        first = int(math.floor(start / BUNCH_NS))
        last = int(math.floor(stop / BUNCH_NS))
        for covered in range(first, last + 1):
            if channel is None:
                self.ext.add(covered)
            else:
                self.samples[covered] |= 1 << channel

    @classmethod
    def read(cls, path):
        stim = cls()
        last_bunch = 0
        with open(path) as handle:
            for line_number, line in enumerate(handle, 1):
                text = line.strip()
                if not text or text.startswith("#"):
                    continue
                fields = text.split()
                try:
                    bunch = int(fields[0])
                    key = fields[1]
                    args = fields[2:]
                except (IndexError, ValueError):
                    raise StimulusError(f"{path}:{line_number}: cannot parse '{text}'")
                if bunch < last_bunch:
                    raise StimulusError(f"{path}:{line_number}: bunch {bunch} out of order")
                last_bunch = bunch
                try:
                    stim.parse(bunch, key, args, line_number)
                except (IndexError, ValueError) as error:
                    raise StimulusError(f"{path}:{line_number}: bad fields for '{key}' ({error})")
        if stim.end is None:
            raise StimulusError(f"{path}: no end line")
        return stim

    def parse(self, bunch, key, args, line_number):
        if key == "build":
            self.build = args[0]
            if self.build != "cont":
                raise StimulusError(f"line {line_number}: only the continuous build is modelled")
        elif key == "mode":
            if args[0] not in ("exact", "lossy"):
                raise ValueError("mode is exact or lossy")
            self.mode = args[0]
        elif key == "fcmd":
            self.fcmd[bunch] = int(args[0], 16) & 0xFF
        elif key == "disc":
            channel = int(args[0])
            if not 0 <= channel < CHANNELS:
                raise ValueError("channel out of range")
            self.add_pulse(bunch, float(args[1]), float(args[2]), channel, line_number)
            flips = int(args[3], 16) if len(args) > 3 else 0
            self.fine_pulses.append((bunch, channel, picoseconds(args[1]), flips, line_number))
        elif key == "tot":
            parse_tot(self, bunch, args, line_number)
            low = int(args[3]) if len(args) > 3 else 1
            count = int(args[4]) if len(args) > 4 else 1
            flips = int(args[5], 16) if len(args) > 5 else 0
            self.fine_tots.append((bunch, int(args[0]), picoseconds(args[1]), int(args[2]), low, count, flips,
                                   line_number))
        elif key == "clocks":
            if bunch != 0 or self.fine_clocks is not None:
                raise ValueError("one clocks line, in bunch 0")
            self.fine_clocks = tuple(int(value) for value in args[:5])
            if len(self.fine_clocks) != 5:
                raise ValueError("clocks needs five fields")
        elif key == "lock":
            self.fine_lock.append((bunch, picoseconds(args[0]), int(args[1]) & 1))
        elif key == "refflip":
            self.fine_reference_flips[bunch] = int(args[0], 16)
        elif key == "skew":
            self.fine_skews.append((bunch, int(args[0])))
        elif key == "taps":
            if bunch != 0 or self.fine_taps is not None:
                raise ValueError("one taps line, in bunch 0")
            self.fine_taps = tuple(int(value) for value in args)
        elif key == "ext":
            self.add_pulse(bunch, float(args[0]), float(args[1]), None, line_number)
        elif key == "gain":
            self.gain[bunch] = int(args[0], 16)
        elif key == "valid":
            self.valid[bunch] = int(args[0]) & 1
        elif key == "veto":
            self.veto.add(bunch)
        elif key == "throttle":
            self.throttle[bunch] = int(args[0]) & 1
        elif key in ("amdef", "amem", "amdualdef", "amdual"):
            # Samples (high, delay, time, delay, low, delay); a single-sample line gives both gains its charge
            channel = int(args[0])
            numbers = [float(arg) for arg in args[1:]]
            if key.startswith("amdual"):
                if len(numbers) != 6:
                    raise ValueError("a dual line needs six values")
                values = (numbers[0], numbers[1], numbers[4], numbers[5], numbers[2], numbers[3])
            else:
                if len(numbers) != 4:
                    raise ValueError("a single line needs four values")
                values = (numbers[0], numbers[1], numbers[2], numbers[3], numbers[0], numbers[1])
            for delay in values[1::2]:
                if not 0.0 <= delay < 1.0:
                    raise ValueError("delay outside [0, 1)")
            if key.endswith("def"):
                self.amdef[channel].append((bunch, values))
            else:
                self.amem[bunch][channel] = values
        elif key == "wr":
            address = int(args[0], 16)
            nbytes = int(args[1])
            value = int(args[2], 16)
            span = int(args[3])
            self.writes.append((bunch, bunch + span, address, nbytes, value))
        elif key == "rd":
            address = int(args[0], 16)
            nbytes = int(args[1])
            span = int(args[2])
            self.reads.append((bunch, bunch + span, address, nbytes))
        elif key == "upset":
            copies = int(args[2])
            if copies not in UPSET_COPIES:
                raise ValueError("copies is a mask of one or two of the three copies")
            self.upsets.append((bunch, args[0], int(args[1]), copies, float(args[3])))
        elif key in FLIP_LIMITS:
            fields = [int(arg) for arg in args[: 2 if key in ("pedflip", "tpflip") else 1]]
            index, bit = fields if len(fields) == 2 else (0, fields[0])
            if not (index < FLIP_LIMITS[key][0] and 0 <= bit < FLIP_LIMITS[key][1]):
                raise ValueError(f"{key} index or bit out of range")
            self.flips.append((bunch, key, index, bit))
        elif key == "setcount":
            if args[0] not in SIG_NAMES or REG[args[0]][4] != "WC":
                raise ValueError(f"{args[0]} is not a counter of the signatures")
            self.deposits.append((bunch, args[0], int(args[1])))
        elif key == "end":
            self.end = bunch
            self.drain = int(args[0])
        else:
            raise StimulusError(f"line {line_number}: unknown keyword '{key}'")

    def fine_model(self):
        """The interpolator model of this stimulus, built once for both runs."""
        if self.fine is None:
            try:
                self.fine = FineModel(self)
            except FineError as error:
                raise StimulusError(f"fine time stamps: {error}")
        return self.fine

    def stored(self, bunch, channel):
        values = self.amem.get(bunch)
        if values and channel in values:
            return values[channel]
        history = self.amdef.get(channel)
        if not history:
            return (0.0, 0.5, 0.0, 0.5, 0.0, 0.5)
        index = bisect.bisect_right([entry[0] for entry in history], bunch) - 1
        return history[max(index, 0)][1]


# Model objects


class Column:
    __slots__ = ("bunch", "col", "bcid", "hit", "gain")

    def __init__(self, bunch, col, bcid, hit, gain):
        self.bunch = bunch
        self.col = col
        self.bcid = bcid
        self.hit = hit
        self.gain = gain


class Event:
    __slots__ = (
        "evnum",
        "accept",
        "target",
        "bcid",
        "flags",
        "columns",
        "cfg",
        "words",
        "kind",
        "column_words",
        "window",
        "sent",
        "fine_items",
    )

    def __init__(self, evnum, accept, target, bcid, flags, columns, cfg, kind="event"):
        self.evnum = evnum
        self.accept = accept
        self.target = target
        self.bcid = bcid
        self.flags = flags
        self.columns = columns
        self.cfg = cfg
        self.words = None
        self.kind = kind
        self.column_words = []
        self.window = None
        self.sent = None
        self.fine_items = []


def stored_overflow(kind, event):
    # Only records that keep their BCID take an overflow FIFO entry
    return kind == "overflow" and not event.flags & FLAG["bcid_unknown"]


class Timing:
    """Estimate of the accept queue, the stream, the core and the uplink in bunch steps."""

    def __init__(self, stream_depth):
        self.stream_depth = stream_depth
        self.queue = collections.deque()
        self.ovf_fifo = 0
        self.crossing = collections.deque()
        self.job = None
        self.derand = 0
        self.ready = collections.deque()
        self.sending = 0
        self.on_line = None
        self.gap = 0
        self.returns = collections.defaultdict(list)

    def idle(self):
        return not (self.queue or self.crossing or self.job or self.ready or self.sending)

    def push(self, kind, event):
        if kind == "config":
            if self.queue and self.queue[-1][0] == "config":
                return
            self.queue.append(["config", 1, None])
            return
        entries = 1 + len(event.columns)
        self.queue.append([kind, entries, event])
        if stored_overflow(kind, event):
            self.ovf_fifo += 1

    def level(self):
        # Overflow records take no entry of their own, but keep the entry they are counted on until the last one is sent
        entries = sum(1 for entry in self.queue if entry[0] != "overflow")
        return entries + int(bool(self.queue) and self.queue[0][0] == "overflow")

    def core_columns(self):
        held = [entry[2].col for entry in self.crossing if entry[0] == "column"]
        if self.job is not None and self.job[0] == "column":
            held.append(self.job[2].col)
        return held

    def clear_bunch_side(self):
        events = [item[2] for item in self.queue if item[0] != "config"]
        self.queue.clear()
        self.ovf_fifo = 0
        return events

    def clear_core_side(self):
        events = []
        for entry in self.crossing:
            if entry[1] is not None and entry[1] not in events:
                events.append(entry[1])
        if self.job is not None and self.job[4] is not None and self.job[4] not in events:
            events.append(self.job[4])
        events.extend(event for event in self.ready if event not in events)
        self.crossing.clear()
        self.job = None
        self.ready.clear()
        self.derand = self.sending
        return events

    def step(self, bunch, throttle, gap_setting, model):
        # Send one uplink word
        if self.sending:
            self.sending -= 1
            self.derand -= 1
            if not self.sending:
                self.gap = gap_setting
                self.on_line.sent[1] = bunch
        elif self.gap:
            self.gap -= 1
        elif self.ready and not throttle:
            event = self.ready.popleft()
            self.sending = len(event.words) - 1
            self.derand -= 1
            event.sent = [bunch, None]
            self.on_line = event

        # Finish the core job
        if self.job is not None and bunch >= self.job[1]:
            kind, _done, column, words, event, last = self.job
            self.derand += words
            if kind == "column":
                self.returns[bunch + 2].append(column.col)
            if last:
                self.ready.append(event)
            self.job = None

        # Start the next core job
        if self.job is None and self.crossing:
            kind, event, column, last = self.crossing[0]
            if kind == "column":
                if DERAND_WORDS - self.derand >= 1 + CHANNELS + 4:
                    self.crossing.popleft()
                    index = event.columns.index(column)
                    cycles = model.column_time(event, column)
                    done = bunch + max(1, int(math.ceil(cycles / CORE_PER_BUNCH)))
                    self.job = ["column", done, column, event.column_words[index], event, last]
            elif kind == "event":
                self.crossing.popleft()
                self.job = ["event", bunch + 1, None, 4, event, last]
            else:
                self.crossing.popleft()
                self.job = ["config", bunch + 1, None, 0, None, False]

        # Write one stream entry
        if self.queue and len(self.crossing) < self.stream_depth:
            head = self.queue[0]
            kind, remaining, event = head
            if kind == "config":
                self.crossing.append(("config", None, None, False))
            else:
                sent = 1 + len(event.columns) - remaining
                if sent == 0:
                    self.crossing.append(("event", event, None, not event.columns))
                else:
                    column = event.columns[sent - 1]
                    self.crossing.append(("column", event, column, sent == len(event.columns)))
            head[1] -= 1
            if head[1] == 0:
                self.queue.popleft()
                if stored_overflow(kind, event):
                    self.ovf_fifo -= 1


# Model


class Model:
    def __init__(self, stim, ideal=True, stream_depth=4):
        self.stim = stim
        self.ideal = ideal
        self.timing = None if ideal else Timing(stream_depth)
        self.regs = bytearray(256)
        for name, addr, nbytes, _width, reset, _access in REGISTERS:
            self.set_reg(name, reset)
        self.counters = {name: 0 for name in COUNTERS}
        self.ped = [PED_RESET] * (2 * CHANNELS)
        self.stats = Statistics()
        self.tp = TpModel(stim)
        self.core_counters = {name: 0 for name in CORE_COUNTERS}
        self.ind_status = 0
        self.ind_known = (1 << 64) - 1
        self.finalized = []
        self.shadow = {}
        self.load_shadows()
        self.core_cfg = self.snapshot_core()
        self.running = False
        self.selecting = False
        self.select_from = 0
        self.bcid = 0
        self.bcid_known = False
        self.bcid_history = {}
        self.jumps = []
        self.orbit = 0
        self.evcnt = 0
        self.free = (1 << COLUMNS) - 1
        self.selected = {}
        self.pending = collections.deque()
        self.blind = collections.deque()
        self.automask = 0
        self.rate_counts = [0] * CHANNELS
        self.rate_start = 0
        self.cmd_error = False
        self.soft_reset_flag = False
        self.lost_since_reset = 0
        self.handshake_until = -1
        self.sreset_windows = []
        self.windows = []
        self.removed = []
        self.unknown_counters = {}
        self.boundary_lw = None
        self.deferred_until = None
        self.events = []
        self.notes = []
        self.read_results = []
        self.gain_level = 0
        self.valid_level = 0
        self.throttle_level = 0
        self.gain_at = {}
        self.valid_at = {}
        self.status = {name: 0 for name in TIMED_STATUS}
        self.status_since = {name: 0 for name in TIMED_STATUS}
        self.write_stop = None
        self.boundary_early = None
        self.sig_initial_table = self.table_bytes()
        self.sig_table = []
        self.sig_boundaries = []
        self.sig_core_resets = []
        self.sig_upsets = []

    # Registers

    def get_reg(self, name):
        addr, nbytes, width, _reset, _access = REG[name]
        value = int.from_bytes(self.regs[addr : addr + nbytes], "little")
        return value & ((1 << width) - 1)

    def set_reg(self, name, value):
        addr, nbytes, width, _reset, _access = REG[name]
        value &= (1 << width) - 1
        self.regs[addr : addr + nbytes] = value.to_bytes(nbytes, "little")

    def load_shadows(self):
        self.shadow = {name: self.get_reg(name) for name in SHADOWED}
        self.shadow["LATENCY"] = max(1, self.shadow["LATENCY"])
        self.shadow["DEPTH"] = min(COLUMNS, max(4, self.shadow["DEPTH"]))
        self.shadow["RATE_WINDOW"] = max(1, self.shadow["RATE_WINDOW"])

    def snapshot_core(self):
        return {
            "ch_mask": self.get_reg("CH_MASK"),
            "res": min(12, max(8, self.get_reg("RESOLUTION"))),
            "ramp_reset": max(1, self.get_reg("RAMP_RESET")),
            "ramp_settle": self.get_reg("RAMP_SETTLE"),
            "ped_sub": self.get_reg("PED_CTRL") & 3,
            "ped_sup": (self.get_reg("PED_CTRL") >> 2) & 3,
            "trunc": min(511, max(4, self.get_reg("TRUNC_LIMIT"))),
            "derand_hw": self.get_reg("DERAND_HW"),
            "time_src": self.get_reg("FINE_CTRL") & 1,
            "gain_mode": self.get_reg("GAIN_CTRL") & 3,
            "gain_switch": self.get_reg("GAIN_CTRL") >> 4,
        }

    def count_core(self, name):
        self.core_counters[name] = min(0xFFFFFFFF, self.core_counters[name] + 1)

    def count(self, name, amount=1):
        width = REG[name][2]
        self.counters[name] = min((1 << width) - 1, self.counters[name] + amount)

    def write_bytes(self, address, nbytes, value):
        actions = {"SOFT_RESET": 0, "IND_CMD": 0}
        for index in range(nbytes):
            byte = (value >> (8 * index)) & 0xFF
            addr = (address + index) & 0xFF
            name = REG_AT.get(addr)
            if name is None:
                continue
            reg_addr, _nbytes, width, _reset, access = REG[name]
            shift = 8 * (addr - reg_addr)
            if access == "RW":
                mask = ((1 << width) - 1) >> shift & 0xFF
                mask &= ~(READ_ZERO.get(name, 0) >> shift)
                self.regs[addr] = byte & mask
            elif access == "W1S":
                actions[name] |= byte
            elif access == "W1C" and name == "AUTOMASK":
                self.automask &= ~(byte << shift)
            elif access == "WC":
                self.counters[name] = 0
        return actions

    def read_value(self, name, start):
        if name in TIMED_STATUS:
            if self.status_since[name] > start - STATUS_SETTLE_BUNCHES:
                self.notes.append(f"bunch {start}: {name} changes during the read, not compared")
                return self.status[name], 0
            return self.status[name]
        if name == "TRAIN_PHASE":
            return 0
        if name in SIG_NAMES:
            return None
        if name == "IND_DATA":
            return self.get_reg(name), self.ind_known
        if name == "IND_STATUS":
            return self.ind_status
        if name in self.counters:
            return self.counters[name]
        if name == "AUTOMASK":
            return self.automask
        if name == "EVENT_COUNT":
            return self.evcnt
        if name == "ORBIT":
            return self.orbit
        if name in ("SOFT_RESET", "IND_CMD"):
            return 0
        if name in ("BCID", "STATUS"):
            return None
        return self.get_reg(name)

    def read_bytes(self, address, nbytes, start):
        value = 0
        mask = 0
        for index in range(nbytes):
            addr = (address + index) & 0xFF
            name = REG_AT.get(addr)
            byte, known = 0, 0xFF
            if name is not None:
                field = self.read_value(name, start)
                if isinstance(field, tuple):
                    field, bits = field
                    known = (bits >> (8 * (addr - REG[name][0]))) & 0xFF
                if field is None:
                    known = 0
                else:
                    byte = (field >> (8 * (addr - REG[name][0]))) & 0xFF
            value |= byte << (8 * index)
            mask |= known << (8 * index)
        return value, mask

    def sample_status(self, bunch):
        depth_mask = (1 << self.shadow["DEPTH"]) - 1
        values = {
            "FREE_COLUMNS": bin(self.free & depth_mask).count("1"),
            "AQ_LEVEL": self.timing.level() if self.timing is not None else 0,
        }
        for name, value in values.items():
            if value != self.status[name]:
                self.status[name] = value
                self.status_since[name] = bunch

    # Stored values

    def column_time(self, event, column):
        cfg = event.cfg
        charge, times = [], []
        shift = CODE_BITS - cfg["res"]
        for channel in range(CHANNELS):
            if (cfg["ch_mask"] >> channel) & 1:
                continue
            q, dq, t, dt, low, dlow = self.stim.stored(column.bunch, channel)
            high_code = convert(q, dq, cfg["res"])[0] >> shift
            low_code = convert(low, dlow, cfg["res"])[0] >> shift

            # A dual run waits for both comparators, a single one for the sample of the captured gain
            if cfg["gain_mode"] != GAIN_EXTERNAL:
                charge.append(max(high_code, low_code))
            else:
                charge.append(high_code if (column.gain >> channel) & 1 else low_code)
            times.append(convert(t, dt, cfg["res"])[0] >> shift)
        channels = CHANNELS - bin(cfg["ch_mask"]).count("1")
        if cfg["time_src"]:
            # The charge run alone, and a drain that port turns can stretch to twice its length
            return column_cycles([charge], cfg["res"], cfg["ramp_reset"], cfg["ramp_settle"], 2 * channels)
        return column_cycles([charge, times], cfg["res"], cfg["ramp_reset"], cfg["ramp_settle"], channels)

    # Phase boundaries and resets

    def boundary(self, bunch):
        stops = [stop for start, stop, *_rest in self.stim.writes if start <= bunch < stop]
        if stops:
            self.boundary_early = bunch if self.boundary_early is None else self.boundary_early
            self.deferred_until = max(stops + [self.deferred_until or 0])
            self.notes.append(f"bunch {bunch}: phase boundary inside an I2C write, applied at {self.deferred_until}")
            return
        self.apply_boundary(bunch)

    def apply_boundary(self, bunch):
        self.sig_boundaries.append((bunch if self.boundary_early is None else self.boundary_early, bunch))
        self.boundary_early = None
        old = (self.shadow["LATENCY"], self.shadow["WINDOW"])
        self.load_shadows()
        self.tp.boundary(bunch, self.shadow["TP_CTRL"])
        new = (self.shadow["LATENCY"], self.shadow["WINDOW"])
        if new != old:
            while self.pending:
                self.free_column(self.pending.popleft().col)
            self.blind.clear()
            self.boundary_lw = (bunch, new[0] + new[1])
        mode = self.core_cfg["gain_mode"]
        self.core_cfg = self.snapshot_core()
        if self.stats.busy:
            resolution = self.core_cfg["res"] != self.stats.run_res
            mode_change = self.core_cfg["gain_mode"] != mode
            if resolution or mode_change:
                self.end_statistics(bunch, aborted=True, resolution=resolution, mode=mode_change)
        if self.timing is not None:
            self.timing.push("config", None)

    def end_statistics(self, bunch, aborted=False, resolution=False, mode=False):
        writes = any(self.stats.enabled(channel) and self.stats.full(channel) for channel in range(CHANNELS))
        self.stats.finish(self.ped, aborted, resolution, mode)
        if writes:
            self.sig_table.append((bunch, bunch + FINALIZE_LATE_BUNCHES, self.table_bytes(), True))
        self.finalized.append((bunch, aborted, resolution, mode))
        changes = [name for name, changed in (("resolution", resolution), ("gain mode", mode)) if changed]
        reason = f"a {' and '.join(changes)} change" if changes else "an abort" if aborted else "its last sample"
        self.notes.append(f"bunch {bunch}: statistics run ends on {reason}, unfilled {self.stats.unfilled:016x}")

    def soft_reset(self, bunch, bits, stop=None):
        all_columns = (1 << COLUMNS) - 1
        self.tp.soft_reset(bunch, bits)
        self.handshake_until = bunch + HANDSHAKE_BUNCHES
        self.sreset_windows.append({"stop": bunch if stop is None else stop, "apply": bunch, "bits": bits})
        if bits & 1:
            self.pending.clear()
            self.blind.clear()
            self.selected.clear()
            self.automask = 0
            self.rate_counts = [0] * CHANNELS
            # The core drops its events in either handshake, and every column comes back
            if self.timing is not None:
                for event in self.timing.clear_bunch_side() + self.timing.clear_core_side():
                    self.drop_event(event, bunch, "bunch soft reset")
            self.free = all_columns
            self.soft_reset_flag = True
        if bits & 2:
            self.sig_core_resets.append((bunch if stop is None else stop, bunch + HANDSHAKE_BUNCHES))
            if self.stats.busy:
                self.end_statistics(bunch, aborted=True)
            if self.timing is not None:
                for col in self.timing.core_columns():
                    self.free_column(col)
                for event in self.timing.clear_core_side():
                    self.drop_event(event, bunch, "core soft reset")
            self.soft_reset_flag = True
        if self.timing is not None:
            self.timing.push("config", None)

    def drop_event(self, event, bunch, reason):
        if event in self.events:
            self.events.remove(event)
        self.lost_since_reset += 1
        self.notes.append(f"bunch {bunch}: event {event.evnum} lost to the {reason}")

    def free_column(self, col):
        self.free |= 1 << col

    # I2C

    def apply_write(self, bunch, address, nbytes, value, start=None):
        self.write_stop = bunch if start is None else start + i2c_write_stop(nbytes)
        was_running = self.get_reg("CTRL") & 1
        actions = self.write_bytes(address, nbytes, value)
        running = self.get_reg("CTRL") & 1
        if running and not was_running:
            self.running = True
            self.selecting = True
            self.select_from = bunch + 2
            self.rate_counts = [0] * CHANNELS
            self.rate_start = bunch
            self.boundary_early = self.write_stop
            self.boundary(bunch)
        elif was_running and not running:
            self.running = False
            self.selecting = False
        if actions["SOFT_RESET"] & 3:
            stop = None if start is None else start + i2c_write_stop(nbytes)
            self.soft_reset(bunch, actions["SOFT_RESET"], stop)
        if actions["IND_CMD"] & 3:
            self.indirect(bunch, actions["IND_CMD"])

    def indirect(self, bunch, command):
        addr = self.get_reg("IND_ADDR")
        target, index = addr >> 12, addr & 0xFFF
        data = self.get_reg("IND_DATA")
        write = command == 2
        self.ind_status = 0
        if write and (target == TARGET_PED and index < 2 * CHANNELS or target == TARGET_TP and index < TP_SETTINGS):
            covered = (self.write_stop, self.write_stop + INDIRECT_LATE_BUNCHES, None, True)
        else:
            covered = None
        if target == TARGET_PED and index < 2 * CHANNELS:
            if write:
                self.ped[index] = data
            else:
                self.load_ind_data(self.ped[index])
        elif target == TARGET_COUNTERS and index < len(CORE_COUNTERS):
            name = CORE_COUNTERS[index]
            if write:
                self.core_counters[name] = 0
            else:
                self.load_ind_data(self.core_counters[name])
        elif target == TARGET_STATS and index == 0:
            if write:
                self.stats_control(bunch, data)
            else:
                self.load_ind_data(*self.stats.control())
        elif target == TARGET_STATS and index == 1:
            if write:
                self.stats.mask = data & ((1 << CHANNELS) - 1)
            elif self.stats.mask is None:
                self.load_ind_data(0, 0)
            else:
                self.load_ind_data(self.stats.mask)
        elif target == TARGET_STATS and index == 2 and not write:
            self.load_ind_data(self.stats.unfilled)
        elif target == TARGET_TP and index < TP_SETTINGS:
            answer = self.tp.indirect(bunch, index, write, data)
            if not write:
                self.load_ind_data(answer)
        else:
            self.ind_status = STATUS_ERROR
            self.notes.append(f"bunch {bunch}: indirect access to target {target} index {index} answers ERROR")
        if covered is not None:
            self.sig_table.append(covered[:2] + (self.table_bytes(), True))

    def table_bytes(self):
        return table_image(self.ped, tp_words_of(self.tp.settings))

    def upsets_at(self, bunch):
        """Upsets and flips of the stimulus in this bunch; a double upset of a register changes its value."""
        for _bunch, target, bit, copies, offset in self.stim.upsets_by_bunch.get(bunch, []):
            double = bin(copies).count("1") == 2
            effect = None
            if target in SHADOW_TARGETS:
                group = "shadow"
                if double:
                    if bit not in UNUSED_SHADOW_BITS.get(target, ()):
                        raise StimulusError(f"bunch {bunch}: a double upset of {target} bit {bit} is not modelled")
                    effect = ("shadow", (target, bit))
            elif target in REG and REG[target][4] == "RW":
                address, _nbytes, width, _reset, _access = REG[target]
                if bit >= width:
                    raise StimulusError(f"bunch {bunch}: {target} has no bit {bit}")
                group = "reg"
                if double:
                    effect = ("register", address + bit // 8, 1 << bit % 8)
                    self.regs[address + bit // 8] ^= 1 << bit % 8
            else:
                raise StimulusError(f"bunch {bunch}: {target} is not a triplicated register")
            maybe = not UPSET_SETTLE_NS <= offset <= BUNCH_NS - UPSET_SETTLE_NS
            if maybe and effect is not None:
                raise StimulusError(f"bunch {bunch}: a double upset near a bunch edge is not modelled")
            self.sig_upsets.append((bunch, group, effect, maybe))
        for _bunch, key, index, bit in self.stim.flips_by_bunch.get(bunch, []):
            if key == "pedflip":
                self.ped[index] ^= 1 << bit
            elif key == "tpflip":
                if index < CHANNELS and bit > 10:
                    raise StimulusError(f"bunch {bunch}: trigger-primitive channel setting has no bit {bit}")
                if self.shadow["TP_CTRL"] & 1:
                    raise StimulusError(f"bunch {bunch}: a flipped setting with the link enabled is not modelled")
                self.tp.settings.write(index, self.tp.settings.read(index) ^ 1 << bit)
            if key in ("pedflip", "tpflip"):
                self.sig_table.append((bunch, bunch, self.table_bytes(), False))

    def load_ind_data(self, value, known=(1 << 64) - 1):
        self.set_reg("IND_DATA", value)
        self.ind_known = known

    def stats_control(self, bunch, data):
        stats = self.stats
        if stats.busy:
            if data >> 9 & 1:
                self.end_statistics(bunch, aborted=True)
            return
        stats.k = min(STATS_K_MAX, max(STATS_K_MIN, data & 0xF))
        stats.gain = data >> 4 & 1
        if data >> 8 & 1:
            stats.start(self.core_cfg["res"])
            self.notes.append(f"bunch {bunch}: statistics run starts, K {stats.k}, gain {stats.gain}")

    # Bunch processing

    def hits_of(self, bunch):
        sample = self.stim.samples.get(bunch, 0)
        previous = self.stim.samples.get(bunch - 1, 0)
        raw = sample & ~previous
        trig = self.shadow["TRIG_CTRL"]
        mask = self.shadow["CH_MASK"]
        valid = raw
        if trig & 1 and bunch in self.stim.ext:
            valid |= ~mask & ((1 << CHANNELS) - 1)
        if trig & 2 and not self.valid_at.get(bunch, 0):
            valid = 0
        valid &= ~mask & ~self.automask
        return raw, valid

    def rate_update(self, bunch, raw):
        window = self.shadow["RATE_WINDOW"]
        if bunch - self.rate_start >= window:
            self.rate_start += ((bunch - self.rate_start) // window) * window
            self.rate_counts = [0] * CHANNELS
        if not raw:
            return
        limit = self.shadow["RATE_LIMIT"]
        for channel in range(CHANNELS):
            if (raw >> channel) & 1:
                self.rate_counts[channel] += 1
                if (
                    self.shadow["TRIG_CTRL"] & 4
                    and self.rate_counts[channel] > limit
                    and not (self.automask >> channel) & 1
                ):
                    self.automask |= 1 << channel
                    self.count("CNT_AUTOMASK")

    def process(self, bunch):
        stim = self.stim
        self.upsets_at(bunch)

        # Finish the I2C transactions that stop here
        for start, stop, address, nbytes, value in self.writes_at.get(bunch, []):
            self.apply_write(bunch, address, nbytes, value, start)
        if self.deferred_until is not None and bunch >= self.deferred_until:
            self.deferred_until = None
            self.apply_boundary(bunch)
        for start, stop, address, nbytes in self.reads_at.get(bunch, []):
            value, mask = self.read_bytes(address, nbytes, start)
            self.read_results.append((start, address, nbytes, value, mask))

        # Decode the fast command; the bunch domain ignores its inputs until its reset synchronizer releases it
        code = stim.fcmd.get(bunch, 0) if bunch >= RESET_SYNC_BUNCHES else 0
        command, status = fcmd_decode(code)
        if status == "sec":
            self.count("CNT_FCMD_SEC")
        elif status == "ded":
            self.count("CNT_FCMD_DED")
            self.cmd_error = True
        jump = command in (CMD_BC0, CMD_ACCEPT_BC0, CMD_RESYNC)
        if jump:
            self.jumps.append((bunch, (self.bcid + 1) % BCID_MOD))
            while self.jumps and self.jumps[0][0] < bunch - 600:
                self.jumps.pop(0)
            self.bcid = self.get_reg("BC0_OFFSET")
            self.bcid_known = True
        elif bunch > 0:
            self.bcid = (self.bcid + 1) % BCID_MOD
        self.bcid_history[bunch] = self.bcid if self.bcid_known else None
        self.bcid_history.pop(bunch - 600, None)
        if command in (CMD_BC0, CMD_ACCEPT_BC0):
            self.orbit = (self.orbit + 1) & 0xFFFF
        if command == CMD_RESYNC:
            self.boundary(bunch)

        # Hits and the column decision
        raw, valid = self.hits_of(bunch) if bunch >= RESET_SYNC_BUNCHES else (0, 0)
        self.rate_update(bunch, raw)
        if bunch + 1 in stim.veto:
            self.count("CNT_VETO")
        vetoed = bunch + 1 in stim.veto
        col = self.selected.pop(bunch, None)
        in_handshake = bunch <= self.handshake_until
        if col is not None:
            if valid and not vetoed:
                gain = self.gain_at.get(bunch, 0)
                self.pending.append(Column(bunch, col, self.bcid_history[bunch], valid, gain))
            else:
                self.free_column(col)
        elif valid and not vetoed and self.running and not in_handshake:
            self.blind.append(bunch)
            self.count("CNT_BLIND")

        # Accept
        if command in (CMD_ACCEPT, CMD_ACCEPT_BC0) and self.running:
            self.accept(bunch)
        if command == CMD_ECR:
            self.evcnt = 0

        # Release what no later accept can match
        span = self.shadow["LATENCY"] + self.shadow["WINDOW"]
        while self.pending and self.pending[0].bunch + span <= bunch:
            self.free_column(self.pending.popleft().col)
        while self.blind and self.blind[0] + span <= bunch:
            self.blind.popleft()
        self.tp.bunch(bunch, self.bcid_history[bunch], self.shadow["CH_MASK"] | self.automask)

    def accept(self, bunch):
        evnum = self.evcnt
        self.evcnt = (self.evcnt + 1) & EVNUM_MASK
        in_handshake = bunch <= self.handshake_until
        if in_handshake and not self.ideal:
            self.lost_since_reset += 1
            self.notes.append(f"bunch {bunch}: event {evnum} accepted during a soft-reset handshake, lost")
            return
        latency = self.shadow["LATENCY"]
        window = self.shadow["WINDOW"]
        target = bunch - latency
        first = target - window
        flags = 0
        if self.cmd_error:
            flags |= FLAG["cmd_error"]
            self.cmd_error = False
        if self.soft_reset_flag and not in_handshake:
            flags |= FLAG["soft_reset"]
            self.soft_reset_flag = False
            if self.lost_since_reset:
                self.count("CNT_SRESET_LOST", self.lost_since_reset)
                self.lost_since_reset = 0

        # Header BCID of the target bunch
        bcid = self.bcid_history.get(target)
        if bcid is None:
            raise StimulusError(f"bunch {bunch}: accept before the BCID is set by a BC0 or RESYNC")
        crossed = [jump for jump in self.jumps if target < jump[0] <= bunch]
        if len(crossed) > 1:
            self.notes.append(f"bunch {bunch}: more than one BC0 or RESYNC inside the latency")
        if any(first < jump[0] <= target for jump in self.jumps):
            self.notes.append(f"bunch {bunch}: BC0 or RESYNC inside the window, bunch offsets not defined")

        # Match the head of the pending list
        columns = []
        change = self.boundary_lw
        if change is not None and bunch < change[0] + change[1] and first < change[0]:
            flags |= FLAG["config_change"]
        else:
            taken = []
            for index, column in enumerate(self.pending):
                if index >= MAX_MATCH:
                    break
                if (target - column.bunch) % TS_MOD <= window:
                    taken.append(column)
            for column in taken:
                self.pending.remove(column)
            columns = taken
        if any(first <= blind <= target for blind in self.blind):
            flags |= FLAG["data_lost"]

        cfg = self.core_cfg
        event = Event(evnum, bunch, target, bcid, flags, columns, cfg)
        if self.timing is not None and self.timing.level() >= AQ_ENTRIES:
            for column in columns:
                self.free_column(column.col)
            event.columns = []
            event.kind = "overflow"
            event.flags |= FLAG["overflow"]
            if self.timing.ovf_fifo >= OVF_DEPTH:
                event.flags = FLAG["overflow"] | FLAG["bcid_unknown"]
                event.bcid = 0
            self.count("CNT_OVERFLOW")
        elif self.ideal:
            for column in columns:
                self.free_column(column.col)
        self.build_frame(event)
        self.events.append(event)
        if self.timing is not None:
            self.timing.push(event.kind, event)

    # Event building

    def build_frame(self, event):
        cfg = event.cfg
        res = cfg["res"]
        mode = cfg["gain_mode"]
        body = []
        flags = event.flags
        event.fine_items = []
        for column in event.columns:
            channel_words = []
            faults = set()
            for channel in range(CHANNELS):
                if (cfg["ch_mask"] >> channel) & 1:
                    continue
                q, dq, t, dt, low_value, low_delay = self.stim.stored(column.bunch, channel)
                high = convert(q, dq, res)
                low = convert(low_value, low_delay, res)
                gain, charge, channel_faults = pick_gain(
                    mode, cfg["gain_switch"], (column.gain >> channel) & 1, high, low
                )
                time_code, time_flag = convert(t, dt, res)
                item = None
                if cfg["time_src"]:
                    hit = (column.hit >> channel) & 1
                    options = self.stim.fine_model().options(column.bunch, channel) if hit else [NO_STAMP]
                    time_code, time_flag = options[0], ""
                    item = [column.bunch, channel, hit, options, None]
                    event.fine_items.append(item)
                if time_flag:
                    channel_faults.add(time_flag)
                for flag in channel_faults:
                    flags |= FLAG["conv_" + flag]
                    faults.add(flag)
                hit = (column.hit >> channel) & 1
                subtract = (cfg["ped_sub"] >> gain) & 1
                suppress = (cfg["ped_sup"] >> gain) & 1
                if mode == GAIN_EXTERNAL:
                    self.stats.add(channel, gain, charge)
                else:
                    other = (high if gain == LOW_GAIN else low)[0]
                    self.stats.add(channel, gain, charge, other)
                if mode == GAIN_AUTO and gain == LOW_GAIN:
                    self.count("CNT_GAIN_LOW")
                if "timeout" in channel_faults:
                    self.count_core("timeouts")
                if "stuck" in channel_faults:
                    self.count_core("stuck")
                written = charge
                if subtract or suppress:
                    entry = self.ped[gain * CHANNELS + channel]
                    tag = entry >> 61
                    if tag not in (7, res - 8):
                        flags |= FLAG["ped_stale"]
                        faults.add("stale")
                        self.count_core("stale")
                    ped = (entry >> 32) & 0xFFFF
                    thr = entry & 0xFFFF
                    if subtract:
                        written = (max(0, 16 * charge - ped) + 8) >> 4
                    if suppress and 16 * charge <= thr:
                        continue
                channel_words.append(((channel << 26) | (hit << 25) | (gain << 24) | (written << 12) | time_code, item))
            self.count_core("columns")
            for fault in faults:
                self.count(COLUMN_FAULT_COUNTERS[fault])
            if self.stats.busy and self.stats.complete():
                self.end_statistics(event.accept)
            offset = (event.target - column.bunch) % TS_MOD
            body.append(["column", column, offset])
            for word, item in channel_words:
                body.append(["channel", word, item])
        limit = cfg["trunc"] - 4
        if len(body) > limit:
            body = body[:limit]
            flags |= FLAG["truncated"]
        words = [0, 0]
        hits = 0
        column_index = None
        column_words = [0] * len(event.columns)
        position = -1
        for item in body:
            if item[0] == "column":
                column_index = len(words)
                position += 1
                column, offset = item[1], item[2]
                words.append((0xC << 28) | (mode << 26) | (column.col << 16) | (offset << 8))
            else:
                if item[2] is not None:
                    item[2][4] = len(words)
                words.append(item[1])
                words[column_index] += 1
                hits += (item[1] >> 25) & 1
            column_words[position] += 1
        count = len(words) + 2
        error = 1 if flags & (FLAG["conv_timeout"] | FLAG["conv_stuck"]) else 0
        if any(hit and options[0] == NO_STAMP for _bunch, _channel, hit, options, _word in event.fine_items):
            flags |= FLAG["no_stamp"]
        words[0] = (0xA << 28) | (cfg["time_src"] << 27) | ((res - 8) << 24) | event.evnum
        words[1] = (event.bcid << 20) | (flags << 9) | count
        words.append(
            (0xE << 28)
            | (hits << 19)
            | ((1 if flags & FLAG["truncated"] else 0) << 18)
            | (error << 17)
            | ((1 if flags & FLAG["data_lost"] else 0) << 16)
            | (event.evnum & 0xFFFF)
        )
        words.append(frame_crc(words))
        event.flags = flags
        event.words = words
        event.column_words = column_words
        self.count("CNT_FRAMES")
        self.count_core("events")
        if flags & FLAG["truncated"]:
            self.count("CNT_TRUNCATED")
            self.count_core("truncated")

    # Main loop

    def run(self):
        stim = self.stim
        self.writes_at = collections.defaultdict(list)
        for start, stop, address, nbytes, value in stim.writes:
            self.writes_at[stop].append((start, stop, address, nbytes, value))
        self.reads_at = collections.defaultdict(list)
        for start, stop, address, nbytes in stim.reads:
            self.reads_at[stop].append((start, stop, address, nbytes))
        stim.upsets_by_bunch = collections.defaultdict(list)
        for upset in stim.upsets:
            stim.upsets_by_bunch[upset[0]].append(upset)
        stim.flips_by_bunch = collections.defaultdict(list)
        for flip in stim.flips:
            stim.flips_by_bunch[flip[0]].append(flip)

        last = stim.end + stim.drain
        bunch = 0
        while bunch <= last:
            if bunch in stim.gain:
                self.gain_level = stim.gain[bunch]
            if bunch in stim.valid:
                self.valid_level = stim.valid[bunch]
            if bunch in stim.throttle:
                self.throttle_level = stim.throttle[bunch]
            self.gain_at[bunch] = self.gain_level
            self.valid_at[bunch] = self.valid_level
            self.gain_at.pop(bunch - 8, None)
            self.valid_at.pop(bunch - 8, None)

            # Decide and match bunch - 2
            if bunch >= 2:
                self.process(bunch - 2)

            # Columns returned by the core
            if self.timing is not None:
                for col in self.timing.returns.pop(bunch, []):
                    self.free_column(col)
                self.timing.step(bunch, self.throttle_level, max(1, self.get_reg("UPLINK_GAP")), self)

            # Select the capture column of this bunch
            if self.selecting and bunch > self.handshake_until and bunch >= self.select_from:
                depth_mask = (1 << self.shadow["DEPTH"]) - 1
                available = self.free & depth_mask
                if available:
                    col = (available & -available).bit_length() - 1
                    self.free &= ~(1 << col)
                    self.selected[bunch] = col
            self.sample_status(bunch)
            bunch += 1
            if bunch > stim.end + 300 and (self.timing is None or self.timing.idle()):
                break
        if self.timing is not None and not self.timing.idle():
            self.notes.append("estimate: the uplink had not emptied at the end of the drain")
        self.last_bunch = bunch


# Events lost to soft resets


def set_soft_reset_flag(event, on):
    """Set or clear soft_reset in header 1 and redo the CRC."""
    bit = FLAG["soft_reset"] << 9
    words = event.words
    words[1] = words[1] | bit if on else words[1] & ~bit
    words[-1] = frame_crc(words[:-1])
    event.flags = event.flags | FLAG["soft_reset"] if on else event.flags & ~FLAG["soft_reset"]


def throttled_through(stim, first, last):
    """i_up_throttle is high in every bunch from first to last."""
    changes = sorted(stim.throttle.items())
    level = 0
    for bunch, value in changes:
        if bunch > first:
            break
        level = value
    return bool(level) and not any(first < bunch <= last and not value for bunch, value in changes)


def resolve_soft_resets(ideal, estimate=None):
    """Mark the events each soft reset may lose, drop those it must lose, and place the soft_reset flag.

    A soft reset acts between the STOP of its write and the latest end of its handshake. An event accepted
    in that span, or queued before it and not sent 200 bunches before the STOP by the estimate, may be lost
    or sent, so its frame goes into the reset's window. After a bunch soft reset an event queued behind a
    throttle held past the handshake is lost. The first event accepted after the span closes the window and
    carries the flag.
    """
    sent = {(event.evnum, event.accept): event.sent for event in estimate.events} if estimate else {}
    events = ideal.events
    removed = []
    windows = []
    for reset in ideal.sreset_windows:
        stop, bits = reset["stop"], reset["bits"]
        detect = max(reset["apply"], stop + STOP_DETECT_BUNCHES)

        def unsent(event):
            if estimate is None:
                return False
            times = sent.get((event.evnum, event.accept))
            return not times or times[1] is None or times[1] >= stop - SENT_MARGIN

        queued = [
            event
            for event in events
            if event.accept < stop and event.window is None and event not in removed and unsent(event)
        ]
        taken = [event for event in events if stop <= event.accept <= detect]

        # A bunch soft reset waits for the frame on the line
        extra = max((len(event.words) for event in queued + taken), default=0) if bits & 1 else 0
        end = detect + HANDSHAKE_BUNCHES + extra
        window = {"stop": stop, "end": end, "kind": "bunch" if bits & 1 else "core", "events": []}
        for event in queued:
            if bits & 1 and throttled_through(ideal.stim, event.accept, end):
                removed.append(event)
                ideal.notes.append(f"bunch {stop}: event {event.evnum} queued behind the throttle, lost")
            else:
                event.window = window
                window["events"].append(event)
        for event in events:
            if stop <= event.accept <= end:
                event.window = window
                window["events"].append(event)
        closing = next((event for event in events if event.accept > end and event not in removed), None)
        if closing is None:
            raise StimulusError(f"bunch {stop}: no accept after the soft reset to carry its flag")
        window["closing"] = closing
        windows.append(window)
        for event in window["events"]:
            if event.columns and event.accept >= stop:
                ideal.stim.warnings.append(f"bunch {event.accept}: accept after a soft-reset STOP takes a column")
            set_soft_reset_flag(event, False)
        set_soft_reset_flag(closing, True)
        ideal.notes.append(
            f"bunch {stop}: soft reset over by bunch {end}, {len(window['events'])} events may be lost, "
            f"event {closing.evnum} carries the flag"
        )

    for event in removed:
        events.remove(event)
    for window in windows:
        indices = sorted(events.index(event) for event in window["events"])
        if indices and indices[-1] - indices[0] + 1 != len(indices):
            raise StimulusError(f"bunch {window['stop']}: the frames of the soft-reset window are not consecutive")
    ideal.windows = windows
    ideal.removed = removed
    count_soft_reset_losses(ideal)


def count_soft_reset_losses(ideal):
    """CNT_SRESET_LOST from the gaps of the frames sent while a soft reset is pending, and the counter reads."""
    events = ideal.events
    pending = set()
    for window in ideal.windows:
        members = window["events"] + [window["closing"]]
        indices = [events.index(event) for event in members]
        pending.update(range(min(indices), max(indices) + 1))
    additions = []
    expected = 0
    for index, event in enumerate(events):
        if index in pending:
            gap = (event.evnum - expected) & EVNUM_MASK
            amount = min(COUNTER_LIMIT, event.evnum if gap >= (EVNUM_MASK + 1) >> 1 else gap)
            if amount:
                additions.append((event.accept, amount))
                ideal.notes.append(f"bunch {event.accept}: event {event.evnum} adds {amount} to CNT_SRESET_LOST")
        expected = (event.evnum + 1) & EVNUM_MASK

    # Counters that a window leaves open are not compared from its STOP on
    unknown = {}
    for window in ideal.windows:
        if window["events"]:
            names = ["CNT_SRESET_LOST", "CNT_FRAMES"] + (["CNT_TRUNCATED"] if window["kind"] == "core" else [])
            for name in names:
                unknown[name] = min(unknown.get(name, window["stop"]), window["stop"])

    def changes(name):
        if name == "CNT_SRESET_LOST":
            return additions
        removed = [event for event in ideal.removed if name == "CNT_FRAMES" or event.flags & FLAG["truncated"]]
        return [(event.accept, -1) for event in removed]

    clears = collections.defaultdict(list)
    for start, stop, address, nbytes, _value in ideal.stim.writes:
        for name in ("CNT_SRESET_LOST", "CNT_FRAMES", "CNT_TRUNCATED"):
            if address <= REG[name][0] < address + nbytes:
                clears[name].append(stop)

    def adjusted(name, base, stop):
        cleared = max((bunch for bunch in clears[name] if bunch <= stop), default=-1)
        if name != "CNT_SRESET_LOST":
            return base + sum(amount for bunch, amount in changes(name) if cleared < bunch <= stop)
        value = 0
        for bunch, amount in additions:
            if cleared < bunch <= stop:
                value = min(COUNTER_LIMIT, value + amount)
        return value

    stops = {start: stop for start, stop, _address, _nbytes in ideal.stim.reads}
    for position, (start, address, nbytes, value, mask) in enumerate(ideal.read_results):
        stop = stops[start]
        for name in ("CNT_SRESET_LOST", "CNT_FRAMES", "CNT_TRUNCATED"):
            reg_addr, reg_bytes = REG[name][0], REG[name][1]
            if not (address < reg_addr + reg_bytes and reg_addr < address + nbytes):
                continue
            base = 0
            for offset in range(reg_bytes):
                index = reg_addr + offset - address
                if 0 <= index < nbytes:
                    base |= ((value >> (8 * index)) & 0xFF) << (8 * offset)
            field = adjusted(name, base, stop)
            known = 0 if name in unknown and stop >= unknown[name] else 0xFF
            for offset in range(reg_bytes):
                index = reg_addr + offset - address
                if 0 <= index < nbytes:
                    value = value & ~(0xFF << (8 * index)) | ((field >> (8 * offset)) & 0xFF) << (8 * index)
                    mask = mask & ~(0xFF << (8 * index)) | known << (8 * index)
        ideal.read_results[position] = (start, address, nbytes, value, mask)
    last = ideal.last_bunch
    for name in ("CNT_SRESET_LOST", "CNT_FRAMES", "CNT_TRUNCATED"):
        ideal.counters[name] = adjusted(name, ideal.counters[name], last)
    ideal.unknown_counters = unknown


# Fine time stamps


def fine_fields(fine, event, bunch, channel, options):
    """Time fields of a hit channel once the core soft resets are taken into account.

    A core soft reset clears every stamp, and on leaving it the block discards what its registers hold, so a
    column converted after the reset keeps only the stamps of edges latched after its STOP on the pins. An
    event of the reset's window may be converted on either side of it.
    """
    for pins, end in fine.core_resets:
        if bunch > end + 1:
            continue
        after = fine.options(bunch, channel, pins * BUNCH_NS * 1000)
        window = event.window
        if window is not None and window["kind"] == "core" and window["stop"] == pins:
            options = options + [field for field in after if field not in options]
        elif event.accept > end + 1:
            options = after
    return options


def finish_fine(ideal, estimate):
    """Settle the time fields, the no_stamp flag and the CRC of each frame, and the interpolator counters."""
    fine = ideal.stim.fine_model()
    bit = FLAG["no_stamp"] << 9
    alternatives = {}
    headers = {}
    no_stamp = [0, 0]
    for index, event in enumerate(ideal.events):
        if not event.fine_items:
            continue
        certain = maybe = primary = False
        uncertain_frame = event.window is not None
        for item in event.fine_items:
            bunch, channel, hit, options, word = item
            if not hit:
                continue
            options = fine_fields(fine, event, bunch, channel, options)
            item[3] = options
            if word is not None:
                event.words[word] = event.words[word] & ~0xFFF | options[0]
                if len(options) > 1:
                    alternatives[(index, word)] = options
            certain |= options == [NO_STAMP]
            maybe |= NO_STAMP in options
            primary |= options[0] == NO_STAMP
            no_stamp[0] += options == [NO_STAMP] and not uncertain_frame
            no_stamp[1] += NO_STAMP in options
        words = event.words
        words[1] = words[1] | bit if primary else words[1] & ~bit
        event.flags = event.flags | FLAG["no_stamp"] if primary else event.flags & ~FLAG["no_stamp"]
        words[-1] = frame_crc(words[:-1])
        if maybe and not certain:
            headers[index] = [words[1], words[1] ^ bit]

    # Counters, compared at a read after the traffic and never cleared by a write
    bounds = fine.counter_bounds(no_stamp)
    counters = []
    activity = max([event.accept for event in ideal.events] + [0])
    activity = max([activity] + [event.sent[1] for event in estimate.events if event.sent and event.sent[1]])
    for start, stop, address, nbytes, _value in ideal.stim.writes:
        if any(address <= counter + offset < address + nbytes for counter in FINE_COUNTERS.values()
               for offset in (0, 1)):
            raise StimulusError(f"bunch {start}: a write to an interpolator counter is not modelled")
    patched = []
    for start, address, nbytes, value, mask in ideal.read_results:
        for name, counter in FINE_COUNTERS.items():
            inside = [address <= counter + offset < address + nbytes for offset in (0, 1)]
            if not any(inside):
                continue
            if not all(inside):
                raise StimulusError(f"bunch {start}: a read covers one byte of {name}")
            if start < activity + 100:
                raise StimulusError(f"bunch {start}: {name} is read before the last frame has been sent")
            counters.append((start, counter, *bounds[name]))
            for offset in (0, 1):
                position = counter + offset - address
                mask &= ~(0xFF << (8 * position))
                value &= ~(0xFF << (8 * position))
        patched.append((start, address, nbytes, value, mask))
    ideal.read_results = patched
    for name in bounds:
        ideal.counters[name] = bounds[name][0]
    ideal.fine_outputs = (alternatives, headers, counters, bounds)


# Readback signatures and upset counters


def finish_signatures(ideal):
    """Values of the feature's registers at every read, from the timeline of the ideal run."""
    stim = ideal.stim
    timeline = SigTimeline("cont", REGISTERS)
    for start, _stop, address, nbytes, value in stim.writes:
        timeline.write(start, address, nbytes, value)
    for start, _stop, address, nbytes in stim.reads:
        timeline.read(start, address, nbytes)
    for early, late in ideal.sig_boundaries:
        timeline.boundary(early, late)
    for change in ideal.sig_table:
        timeline.table_change(*change)
    for early, late in ideal.sig_core_resets:
        timeline.core_reset(early, late)
    for upset in ideal.sig_upsets:
        timeline.upset(*upset)
    for bunch, key, _index, bit in stim.flips:
        if key == "walkflip":
            timeline.walker_flip(bunch, bit)
        elif key == "msgflip":
            timeline.message_flip(bunch, bit)
    for deposit in stim.deposits:
        timeline.deposit(*deposit)
    for event in ideal.events:
        for _column in event.columns:
            timeline.column(event.accept)
    timeline.initial_table = ideal.sig_initial_table
    timeline.end = ideal.last_bunch
    reads, ranges, final = timeline.predict()

    patched = []
    for position, (start, address, nbytes, value, mask) in enumerate(ideal.read_results):
        reads_by_start = {read[0]: index for index, read in enumerate(timeline.reads)}
        sig_value, sig_mask = reads.get(reads_by_start[start], (0, 0))
        patched.append((start, address, nbytes, value | sig_value, mask | sig_mask))
    ideal.read_results = patched
    ideal.sig_ranges = [(timeline.reads[read][0], timeline.reads[read][1] + index, nbytes, low, span)
                        for nbytes, listed in ((1, ranges), (2, timeline.counter_ranges))
                        for read, index, low, span in listed]
    ideal.sig_advances = [(timeline.reads[first][0], timeline.reads[first][1] + index, timeline.reads[second][0],
                           low, span)
                          for first, index, second, _second_index, low, span in timeline.advances]
    ideal.notes.extend(f"signatures: {note}" for note in timeline.notes)
    for name, value in final.items():
        if name in ideal.counters:
            ideal.counters[name] = value
    ideal.sig_final = final


def write_signatures(directory, ideal):
    with open(os.path.join(directory, "sig.txt"), "w") as handle:
        handle.write("# start address bytes low span: the field that a read at start returns from address lies in\n")
        handle.write("# low .. low + span, modulo its size\n")
        handle.write("# passes: bunch clocks of a register pass and of a table pass with the port idle, shortest and\n")
        handle.write("# longest, for the passes of a span the stimulus does not describe\n")
        handle.write(f"passes {REG_PASS} {TABLE_PASS_BUNCHES[0]} {TABLE_PASS_BUNCHES[1]}\n")
        handle.write("# advance first address second low span: the pass count at address advances by low .. low + span,\n")
        handle.write("# modulo 256, from the read at first to the read at second\n")
        for start, address, nbytes, low, span in ideal.sig_ranges:
            handle.write(f"range {start} {address:02x} {nbytes} {low} {span}\n")
        for first, address, second, low, span in ideal.sig_advances:
            handle.write(f"advance {first} {address:02x} {second} {low % 256} {span}\n")


def masked_words(words):
    """Frame words without the column numbers and the CRC, which depend on conversion timing."""
    masked = list(words[:2])
    index = 2
    while index < len(words) - 2:
        word = words[index]
        masked.append(word & ~(0x1F << 16))
        kept = word & 0x7F
        masked.extend(words[index + 1 : index + 1 + kept])
        index += 1 + kept
    masked.append(words[-2])
    return masked


def compare_runs(ideal, estimate):
    """Classify each ideal event against the estimate: kept, overflow, data_lost, other or in a soft-reset window."""
    by_number = {}
    for event in estimate.events:
        by_number.setdefault((event.evnum, event.accept), event)
    result = collections.Counter()
    windowed = {id(window["closing"]) for window in ideal.windows}
    for event in ideal.events:
        other = by_number.get((event.evnum, event.accept))
        if event.window is not None or id(event) in windowed:
            result["window"] += 1
        elif other is None:
            result["missing"] += 1
        elif masked_words(other.words) == masked_words(event.words):
            result["same"] += 1
        elif other.flags & FLAG["overflow"]:
            result["overflow"] += 1
        elif other.flags & FLAG["data_lost"] and not event.flags & FLAG["data_lost"]:
            result["data_lost"] += 1
        else:
            result["other"] += 1
    return result


def merged_reads(ideal, estimate, lossy):
    """Reads of the ideal run, with the timed status bytes of the estimate; a lossy case keeps only those."""
    merged = []
    for read, timed in zip(ideal.read_results, estimate.read_results, strict=True):
        start, address, nbytes, value, mask = read
        if timed[:3] != read[:3]:
            raise ValueError(f"reads of the two runs differ at bunch {start}")
        for index in range(nbytes):
            name = REG_AT.get((address + index) & 0xFF)
            byte = 0xFF << (8 * index)
            if name in TIMED_STATUS:
                value = value & ~byte | timed[3] & byte
                mask = mask & ~byte | timed[4] & byte
            elif lossy and name not in LOSSY_COMPARED:
                mask &= ~byte
        merged.append((start, address, nbytes, value, mask))
    return merged


def flag_names(flags):
    return ",".join(name for name in FLAG_BITS if flags & FLAG[name]) or "-"


def write_outputs(directory, stim_path, ideal, estimate, comparison, lossy, limits=None):
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "frames.txt"), "w") as handle:
        for event in ideal.events:
            for word in event.words:
                handle.write(f"{word:08x}\n")
    with open(os.path.join(directory, "columns.txt"), "w") as handle:
        for index, event in enumerate(ideal.events):
            for column in event.columns:
                handle.write(f"{index} {column.bunch} {event.cfg['res']} {event.cfg['gain_mode']}\n")
    with open(os.path.join(directory, "events.txt"), "w") as handle:
        handle.write("# frame evnum accept target bcid columns words flags\n")
        for index, event in enumerate(ideal.events):
            bunches = ",".join(str(column.bunch) for column in event.columns) or "-"
            handle.write(
                f"{index} {event.evnum} {event.accept} {event.target} {event.bcid} "
                f"{bunches} {len(event.words)} {flag_names(event.flags)}\n"
            )
    with open(os.path.join(directory, "reads.txt"), "w") as handle:
        for start, address, nbytes, value, mask in merged_reads(ideal, estimate, lossy):
            handle.write(f"{start} {address:02x} {nbytes} {value:0{2 * nbytes}x} {mask:0{2 * nbytes}x}\n")
    lost = comparison["overflow"] + comparison["data_lost"] + comparison["other"] + comparison["missing"]
    total = len(ideal.events)
    with open(os.path.join(directory, "check.txt"), "w") as handle:
        handle.write(f"frames {total}\n")
        handle.write(f"words {sum(len(event.words) for event in ideal.events)}\n")
        handle.write(f"lossy {1 if lossy else 0}\n")
        handle.write(f"predicted_lost {lost}\n")
        handle.write(f"end {ideal.stim.end}\n")
        handle.write(f"drain {ideal.stim.drain}\n")
        handle.write(f"truncated {ideal.counters['CNT_TRUNCATED']}\n")
        for window in ideal.windows:
            if window["events"]:
                indices = [ideal.events.index(event) for event in window["events"]]
                handle.write(f"window {min(indices)} {max(indices)} {window['kind']}\n")
        for key, value in (limits or {}).items():
            handle.write(f"{key} {value}\n")
    flag_totals = collections.Counter()
    for event in ideal.events:
        for name in FLAG_BITS:
            if event.flags & FLAG[name]:
                flag_totals[name] += 1
    with open(os.path.join(directory, "summary.txt"), "w") as handle:
        handle.write(f"stimulus {stim_path}\n")
        handle.write(f"frames {total}\n")
        handle.write(f"columns {sum(len(event.columns) for event in ideal.events)}\n")
        handle.write(f"words {sum(len(event.words) for event in ideal.events)}\n")
        for name in FLAG_BITS:
            handle.write(f"flag {name} {flag_totals[name]}\n")
        for name in COUNTERS:
            if name in ideal.unknown_counters:
                handle.write(f"counter {name} unknown from bunch {ideal.unknown_counters[name]}\n")
            elif ideal.counters[name] is None:
                handle.write(f"counter {name} unknown\n")
            else:
                handle.write(f"counter {name} {ideal.counters[name]}\n")
        handle.write(f"event_count {ideal.evcnt}\n")
        handle.write(f"orbit {ideal.orbit}\n")
        handle.write(f"lossy {1 if lossy else 0}\n")
        for key in ("same", "overflow", "data_lost", "other", "missing", "window"):
            handle.write(f"estimate {key} {comparison[key]}\n")
        handle.write(f"estimate overflow_records {estimate.counters['CNT_OVERFLOW']}\n")
        handle.write(f"estimate blind {estimate.counters['CNT_BLIND']}\n")
        for warning in ideal.stim.warnings:
            handle.write(f"warning {warning}\n")
        for note in ideal.notes:
            handle.write(f"note {note}\n")
        for note in estimate.notes:
            handle.write(f"note estimate: {note}\n")
        for line in ideal.tp.summary():
            handle.write(line + "\n")
        for line in ideal.stim.fine_model().summary():
            handle.write(line + "\n")
        alternatives, headers, counters, bounds = ideal.fine_outputs
        for name, (low, high) in bounds.items():
            handle.write(f"fine counter {name} {low} to {high}\n")
        handle.write(f"fine alternative_fields {len(alternatives)}\n")
        handle.write(f"fine alternative_headers {len(headers)}\n")
    ideal.tp.write(directory)
    write_signatures(directory, ideal)
    write_fine(directory, ideal.stim.fine_model().clocks, alternatives, headers, counters)


def run_model(stim_path, stream_depth=4):
    stim = Stimulus.read(stim_path)
    ideal = Model(stim, ideal=True)
    ideal.run()
    try:
        ideal.tp.finish(ideal, 0, ideal.last_bunch)
    except TpError as error:
        raise StimulusError(f"trigger primitives: {error}")
    estimate = Model(stim, ideal=False, stream_depth=stream_depth)
    estimate.run()
    resolve_soft_resets(ideal, estimate)
    comparison = compare_runs(ideal, estimate)
    finish_fine(ideal, estimate)
    finish_signatures(ideal)
    return ideal, estimate, comparison


def main(argv=None):
    parser = argparse.ArgumentParser(description="Gustavia-ROC reference model")
    parser.add_argument("--stim", help="stimulus file")
    parser.add_argument("--out", help="output folder")
    parser.add_argument("--lossy", action="store_true", help="mark the run as tolerant of lost events")
    parser.add_argument("--stream-depth", type=int, default=4, help="stream entries assumed between queue and core")
    parser.add_argument("--max-lost", type=int, help="lost frames allowed in a lossy run, written to check.txt")
    parser.add_argument("--ped", help="pedestal reference for a file of charge codes, one per line")
    parser.add_argument("--k", type=int, default=10, help="log2 of the sample count for --ped")
    args = parser.parse_args(argv)

    if args.ped:
        with open(args.ped) as handle:
            samples = [int(line.split()[0], 0) for line in handle if line.strip() and not line.startswith("#")]
        mean, std = pedestal_reference(samples)
        print(f"numpy mean {mean:.6f} std {std:.6f} samples {len(samples)}")
        if len(samples) == 1 << args.k:
            entry = pedestal_finalize(samples, args.k)
            print(
                f"finalized ped {entry['ped']} ({entry['ped'] / 16:.4f}) rms {entry['rms']} "
                f"({entry['rms'] / 16:.4f}) thr {entry['thr']}"
            )
        return 0

    if not args.stim or not args.out:
        parser.error("give --stim and --out (or --ped)")
    print(f"model: reading {args.stim}")
    try:
        ideal, estimate, comparison = run_model(args.stim, args.stream_depth)
    except StimulusError as error:
        print(f"model: FAIL {error}")
        return 1
    lossy = args.lossy or ideal.stim.mode == "lossy"
    limits = {"max_lost": args.max_lost} if args.max_lost is not None else None
    write_outputs(args.out, args.stim, ideal, estimate, comparison, lossy, limits)
    print(
        f"model: {len(ideal.events)} frames, {sum(len(e.words) for e in ideal.events)} words, "
        f"estimate same {comparison['same']} overflow {comparison['overflow']} "
        f"data_lost {comparison['data_lost']} other {comparison['other']}"
    )
    for warning in ideal.stim.warnings:
        print(f"model: warning {warning}")
    print(f"model: wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
