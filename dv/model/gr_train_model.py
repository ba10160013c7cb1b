#!/usr/bin/env python3
# Gustavia-ROC train-build reference model

import argparse
import collections
import itertools
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gr_model import (  # noqa: E402
    CHANNELS as STATS_TABLE_CHANNELS,
    CMD_ECR,
    GAIN_AUTO,
    GAIN_EXTERNAL,
    LOW_GAIN,
    PED_RESET,
    READ_ZERO,
    REG,
    REG_AT,
    REGISTERS,
    STATS_K_MAX,
    STATS_K_MIN,
    StimulusError,
    Statistics,
    convert,
    fcmd_decode,
    pick_gain,
)
from gr_sig_model import SIG_COUNTERS, SIG_REGISTERS, I2cTiming, SigTimeline, sig_address, table_image  # noqa: E402

BUNCH_NS = 200.0
CORE_PER_BUNCH = 76.8
CHANNELS = 36
COLUMNS = 16
CHIPS = 4
I2C_BIT_BUNCHES = 50
TOKEN_BUNCHES = 4
WRAP_MOD = 16
BCID_MOD = 4096
TRAIN_MOD = 1 << 14
COUNT_MOD = 1 << 24
HEADER_BITS = 16
WORD_BITS = 16
EOE_BITS = 32
COLUMN_WORDS = 2 * CHANNELS

# Chain timing: a record of L bits takes edges 1 to L after the token's edge 0, the line is
# released at edge L + 1 and end-readout pulses at edge L + 2, which the next chip samples at
# edge L + 3.
TOKEN_TO_FIRST_BIT = 1
LAST_BIT_TO_NEXT_TOKEN = 2

# A map word starting at edge p is sent only if p + HOLD_ROOM <= HOLD_LIMIT, and HOLD_LIMIT acts
# as HOLD_MIN at least
HOLD_ROOM = 49
HOLD_MIN = 50

# Bunches from the acquisition level to the column it opens, the capture pipeline depth
CAPTURE_DELAY = 2

# Edges of the bunch-domain reset synchronizer, during which the handshake pins are not sampled
RESET_SYNC_BUNCHES = 2

# Events closer than this to a predicted chain or conversion boundary make a case ambiguous
MARGIN = 24

# Map words that the chain reader may hold ahead of the line when it closes a record, words of the uplink FIFO,
# bunch clocks after the release of the line by which the dropping of a cut map has ended, and bunch clocks from
# the last dropped word to the end of CONVERSION
READ_AHEAD_WORDS = 2
UPLINK_FIFO_WORDS = 16
DROP_BUNCHES = 24
DROP_TO_END_BUNCHES = 4

# Bunch clocks from the release of the line by the chip before the one a wait is for to the first bunch of the
# stimulus after that wait
WAIT_RESUME_BUNCHES = 3

# Bunches from a STOP on the pins to the end of its soft-reset handshake at the latest: 8 to see the
# STOP and 12 for the handshake
STOP_DETECT_BUNCHES = 8
HANDSHAKE_BUNCHES = 12
SRESET_BUNCHES = STOP_DETECT_BUNCHES + HANDSHAKE_BUNCHES

# Bunch clocks of the testbench's master before the first bit and after the last one up to the STOP
I2C_START_BUNCHES = 12
I2C_STOP_BUNCHES = 38

# Entries of the stream crossing, and the COLUMN entry that the core holds beyond it while it converts
STREAM_DEPTH = 8
CORE_HELD = 1

# Bunch clocks after an edge that a registered output may take to follow it
PIN_SLACK = 2
PINS = ["pwr_analog", "pwr_adc", "pwr_link", "chip_sat", "busy"]

# Phases of the train sequencer
IDLE, ACQUISITION, CONVERSION, CONVERTED, READOUT, DONE = range(6)
PHASE_NAMES = ["IDLE", "ACQUISITION", "CONVERSION", "CONVERTED", "READOUT", "DONE"]

# Registers of the train build: physical depth 16 and the train bit of BUILD_INFO
TRAIN_RESET = {"DEPTH": COLUMNS, "BUILD_INFO": 0x81, "TP_CTRL": 0}
SHADOWED = ["DEPTH", "TRIG_CTRL", "CH_MASK", "FE_SETTLE", "ADC_SETTLE", "HOLD_LIMIT"]

# Counters whose train-build meaning the specification gives
TRAIN_COUNTERS = ["CNT_FCMD_SEC", "CNT_FCMD_DED", "CNT_BLIND", "CNT_VETO", "CNT_AUTOMASK", "CNT_TRUNCATED",
                  "CNT_WRONG_PHASE", "CNT_DROPPED_HITS", "CNT_CONV_TIMEOUT", "CNT_CONV_STUCK", "CNT_PED_STALE",
                  "CNT_SRESET_LOST", "CNT_TP_LOST", "CNT_TP_MISSING", "CNT_GAIN_LOW"]

# Counters made by the core while it converts, and the count of the train each one takes: the column
# flags once per column, and the channels that AUTO picked low
CONVERSION_COUNTERS = {"CNT_CONV_TIMEOUT": "timeout", "CNT_CONV_STUCK": "stuck", "CNT_PED_STALE": "stale",
                       "CNT_GAIN_LOW": "gain_low"}

# Gain modes by their GAIN_CTRL.MODE value, and the mode field of the time and charge words of the chain record
MODE_NAMES = ["EXTERNAL", "AUTO", "HIGH", "LOW"]
MODE_SHIFT = 14

# Status registers of the train build
STATUS_REGISTERS = {0x48: "FREE_COLUMNS", 0x49: "AQ_LEVEL", 0x4A: "TRAIN_PHASE"}

# End-of-event bits
EOE_MARKER = 0b11 << 30
CONV_FAULT = 1 << 29
PED_STALE = 1 << 28
TRUNCATED = 1 << 27
NO_MAP = 1 << 26
SOFT_RESET = 1 << 25

# Registers of the readback signatures and upset counters
REGISTERS = REGISTERS + [row for row in SIG_REGISTERS if row[0] not in REG]
REG = {name: (addr, nbytes, width, reset, access) for name, addr, nbytes, width, reset, access in REGISTERS}
REG_AT = {addr + offset: name for name, addr, nbytes, *_rest in REGISTERS for offset in range(nbytes)}

# Registers with the reset values of the train build
TRAIN_REGISTERS = [(name, addr, nbytes, width, TRAIN_RESET.get(name, reset), access)
                   for name, addr, nbytes, width, reset, access in REGISTERS]

# Upset targets: the triplicated register file, and the shadows of the train build
REGISTER_TARGETS = ["CTRL", "LATENCY", "WINDOW", "DEPTH", "TRIG_CTRL", "BC0_OFFSET", "RATE_WINDOW", "RATE_LIMIT",
                    "AQ_HIGH_WATER", "UPLINK_GAP", "CH_MASK", "RESOLUTION", "RAMP_RESET", "RAMP_SETTLE", "PED_CTRL",
                    "TRUNC_LIMIT", "DERAND_HW", "FE_SETTLE", "ADC_SETTLE", "HOLD_LIMIT", "IND_ADDR", "IND_DATA",
                    "CRC_CTRL", "REG_CRC_REF", "TAB_CRC_REF", "GAIN_CTRL"]
SHADOW_TARGETS = ["BX_SHADOW", "CORE_SHADOW", "CTRL_APPLIED"]

# Double upsets the model follows: bits whose value the train build does not use. LATENCY of the bunch shadows
# is bits 167:160 of bx_cfg_t.
DOUBLE_UPSET_REGISTERS = ["UPLINK_GAP", "BC0_OFFSET", "LATENCY"]
BX_LATENCY_LSB = 160
DOUBLE_UPSET_SHADOW_BITS = {"BX_SHADOW": range(BX_LATENCY_LSB, BX_LATENCY_LSB + 8)}

# I2C times of the testbench's master for the signature timeline, with a STOP seen up to 8 bunches late
I2C_TIMING = I2cTiming(bit=I2C_BIT_BUNCHES, start=I2C_START_BUNCHES, stop=I2C_STOP_BUNCHES,
                       detect=STOP_DETECT_BUNCHES)

# An upset or a flip must land this far from both bunch edges, where a copy's disagreement may not be seen
EDGE_GUARD_NS = 20.0

# Bunch clocks an indirect table write may wait for the column in conversion
INDIRECT_WAIT_BUNCHES = 120


def i2c_write_span(nbytes):
    return I2C_BIT_BUNCHES * (9 * (nbytes + 2) + 4)


def i2c_read_span(nbytes):
    return I2C_BIT_BUNCHES * (9 * (nbytes + 3) + 6)


def i2c_read_stop(nbytes):
    """Bunches from the START of a read to the bunch of its STOP, a repeated START included."""
    return I2C_START_BUNCHES + I2C_BIT_BUNCHES * (9 * (nbytes + 3) + 1) + I2C_STOP_BUNCHES


def read_windows(start, address, nbytes):
    """Bunches in which the chip may fetch each byte of a read that starts at this bunch.

    The first byte is fetched at the SCL edge that ends the read address byte, and each further byte at the
    rising SCL edge of the master's ACK of the byte before, half a bit earlier than a whole byte later. A
    byte of a multi-byte field comes from the latch taken with the field's first byte when the read holds it.
    """
    fetch = start + I2C_START_BUNCHES + I2C_BIT_BUNCHES * (3 * 9 + 1)
    windows = []
    for index in range(nbytes):
        name = REG_AT.get((address + index) & 0xFF)
        first = index
        if name is not None and REG[name][1] > 1 and address <= REG[name][0] <= address + index:
            first = REG[name][0] - address
        at = fetch + 9 * I2C_BIT_BUNCHES * first
        early = I2C_BIT_BUNCHES // 2 if first else 0
        windows.append((at - early - MARGIN, at + MARGIN))
    return windows


def i2c_write_stop(nbytes):
    """Bunches from the START of a write to the bunch of its STOP."""
    return I2C_START_BUNCHES + 9 * I2C_BIT_BUNCHES * (nbytes + 2) + I2C_STOP_BUNCHES


def near_full_scale(stored, resolution):
    """A stored value between 2^R - 2 and about 2^R LSB may or may not fire before the run ends."""
    value = stored / (1 << (12 - resolution))
    full = (1 << resolution) - 1
    return full - 1 < value < full + 3


def train_registers(chip_id):
    """Stored register bytes of a train chip after i_rst_n."""
    regs = bytearray(256)
    for name, addr, nbytes, width, reset, _access in TRAIN_REGISTERS:
        value = (chip_id if name == "CHIP_ID" else reset) & ((1 << width) - 1)
        regs[addr:addr + nbytes] = value.to_bytes(nbytes, "little")
    return regs


def store_write(regs, address, nbytes, value):
    """Store the RW bytes of a write as reads return them; return the other bytes with their register names."""
    others = []
    for index in range(nbytes):
        byte = (value >> (8 * index)) & 0xFF
        addr = (address + index) & 0xFF
        name = REG_AT.get(addr)
        if name is None:
            continue
        reg_addr, _nbytes, width, _reset, access = REG[name]
        if access == "RW":
            writable = ((1 << width) - 1) & ~READ_ZERO.get(name, 0)
            regs[addr] = byte & (writable >> (8 * (addr - reg_addr)) & 0xFF)
        else:
            others.append((name, byte))
    return others


def record_bits(columns):
    return HEADER_BITS + WORD_BITS * columns * (1 + COLUMN_WORDS) + EOE_BITS


def column_cycles(resolution, channels=CHANNELS, ramp_reset=40, ramp_settle=40):
    """Conversion time of one column at most, in core cycles."""
    return 2 * (ramp_reset + ramp_settle + (1 << resolution) + 2) + channels + 3


def hold_words(limit):
    """Map words that fit under the hold limit."""
    first = TOKEN_TO_FIRST_BIT + HEADER_BITS
    room = max(limit, HOLD_MIN) - HOLD_ROOM - first
    return room // WORD_BITS + 1 if room >= 0 else 0


# Stimulus


class TrainStimulus:
    def __init__(self):
        self.mode = "exact"
        self.chips = CHIPS
        self.chip_id = [0x31 + chip for chip in range(CHIPS)]
        self.lines = []
        self.end = None
        self.drain = 0
        self.warnings = []

    @classmethod
    def read(cls, path):
        stim = cls()
        last = 0
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.strip()
                if not text or text.startswith("#"):
                    continue
                fields = text.split()
                try:
                    bunch = int(fields[0])
                    key = fields[1]
                except (IndexError, ValueError):
                    raise StimulusError(f"{path}:{number}: cannot parse '{text}'")
                if bunch < last:
                    raise StimulusError(f"{path}:{number}: bunch {bunch} out of order")
                last = bunch
                try:
                    stim.parse(bunch, key, fields[2:], number)
                except (IndexError, ValueError) as error:
                    raise StimulusError(f"{path}:{number}: bad fields for '{key}' ({error})")
        if stim.end is None:
            raise StimulusError(f"{path}: no end line")
        return stim

    def chip(self, text):
        chip = int(text)
        if not 0 <= chip < self.chips:
            raise ValueError(f"chip {chip} out of range")
        return chip

    def parse(self, bunch, key, args, number):
        line = None
        if key == "build":
            if args[0] != "train":
                raise StimulusError(f"line {number}: the train model reads train stimulus only")
        elif key == "mode":
            self.mode = args[0]
        elif key == "chips":
            self.chips = int(args[0])
        elif key == "chipid":
            self.chip_id[self.chip(args[0])] = int(args[1], 16)
        elif key in ("acq", "conv"):
            line = (key, int(args[0]) & 1)
        elif key == "fcmd":
            line = (key, int(args[0], 16) & 0xFF)
        elif key == "token":
            line = (key,)
        elif key == "wait":
            what = args[0]
            if what not in ("conv", "readout", "token"):
                raise ValueError(f"unknown wait '{what}'")
            line = (key, what, self.chip(args[1]) if what == "token" else None)
        elif key == "disc":
            chip, channel = self.chip(args[0]), int(args[1])
            offset, width = float(args[2]), float(args[3])
            if not 0 <= channel < CHANNELS:
                raise ValueError("channel out of range")
            start, stop = offset, offset + width
            if width < 1.0 or start < 1.0 or stop > BUNCH_NS - 1.0:
                self.warnings.append(f"line {number}: pulse not inside its bunch with 1 ns to spare")
            line = (key, chip, channel)
        elif key == "gain":
            line = (key, self.chip(args[0]), int(args[1], 16))
        elif key == "veto":
            line = (key, self.chip(args[0]))
        elif key in ("amdef", "amem", "amdualdef", "amdual"):
            dual = key.startswith("amdual")
            values = tuple(float(value) for value in args[2:8 if dual else 6])
            if len(values) != (6 if dual else 4):
                raise ValueError("missing sample")
            for delay in values[1::2]:
                if not 0.0 <= delay < 1.0:
                    raise ValueError("delay outside [0, 1)")

            # An old line gives both gains the same sample
            if not dual:
                values = values[:2] + values
            line = ("amdef" if key.endswith("def") else "amem", self.chip(args[0]), int(args[1]), values)
        elif key == "wr":
            line = (key, self.chip(args[0]), int(args[1], 16), int(args[2]), int(args[3], 16), int(args[4]))
        elif key == "rd":
            line = (key, self.chip(args[0]), int(args[1], 16), int(args[2]), int(args[3]))
        elif key in ("upset", "pedflip", "walkflip") and not EDGE_GUARD_NS <= float(args[-1]) <= BUNCH_NS - EDGE_GUARD_NS:
            raise ValueError(f"{key} less than {EDGE_GUARD_NS:g} ns from a bunch edge")
        elif key == "upset":
            chip, target, bit, copies = self.chip(args[0]), args[1], int(args[2]), int(args[3]) & 7
            if target not in REGISTER_TARGETS + SHADOW_TARGETS:
                raise ValueError(f"unknown upset target {target}")
            if bin(copies).count("1") > 1 and not (target in DOUBLE_UPSET_REGISTERS or
                                                   bit in DOUBLE_UPSET_SHADOW_BITS.get(target, ())):
                raise ValueError(f"a double upset of {target} bit {bit} is not modelled")
            line = (key, chip, target, bit, copies)
        elif key == "pedflip":
            index = int(args[1])
            if not 0 <= index < 2 * CHANNELS:
                raise ValueError("pedestal index out of range")
            line = (key, self.chip(args[0]), index, int(args[2]))
        elif key in ("walkflip", "msgflip"):
            line = (key, self.chip(args[0]), int(args[1]))
        elif key == "setcount":
            if args[1] not in SIG_COUNTERS:
                raise ValueError(f"no counter {args[1]} to deposit into")
            line = (key, self.chip(args[0]), args[1], int(args[2]))
        elif key == "end":
            self.end = bunch
            self.drain = int(args[0])
        else:
            raise StimulusError(f"line {number}: unknown keyword '{key}'")
        if line is not None:
            self.lines.append((bunch, line))


# Model of one chip


class Record:
    """One chain record as the line carries it."""

    def __init__(self, chip, chip_id, columns, words, eoe, resolution, note):
        self.chip = chip
        self.header = (0b101 << 13) | (len(columns) << 8) | chip_id
        self.columns = columns
        self.words = words
        self.eoe = eoe
        self.resolution = resolution
        self.cut_low = len(words)
        self.cut_high = len(words)
        self.note = note
        self.token = None
        self.first_bit = None
        self.readout = False
        self.counts = []

    def bits(self):
        return HEADER_BITS + WORD_BITS * self.cut_high + EOE_BITS

    def cut(self, low, high, flags):
        """Keep low to high map words; the truncated bit goes with any word left out."""
        self.cut_low = min(low, len(self.words))
        self.cut_high = min(high, len(self.words))
        self.eoe |= flags
        if self.cut_high < len(self.words):
            self.eoe |= TRUNCATED
        return self.cut_high < len(self.words)


class Chip:
    def __init__(self, model, index, chip_id):
        self.model = model
        self.index = index
        self.chip_id = chip_id
        self.regs = train_registers(chip_id)
        self.counters = {name: 0 for name, *_rest, access in REGISTERS if access == "WC"}
        self.ped = [PED_RESET] * (2 * CHANNELS)
        self.load_shadows()
        self.core_cfg = self.snapshot()
        self.phase = IDLE
        self.train_counter = 0
        self.last_train = 0
        self.rise = None
        self.acquiring_from = None
        self.acq_fall = None
        self.free = (1 << COLUMNS) - 1
        self.selected = {}
        self.committed = []
        self.saturated = False
        self.saturated_other = False
        self.conv_fall = None
        self.conv_end = None
        self.drop = None
        self.drop_words = None
        self.drop_release = None
        self.drop_waits = []
        self.drop_chains = []
        self.map = None
        self.map_lost = False
        self.sreset_flag = False
        self.gain_level = 0
        self.gain_at = {}
        self.hits = collections.defaultdict(int)
        self.vetoes = set()
        self.amdef = collections.defaultdict(list)
        self.amem = collections.defaultdict(dict)
        self.columns_file = []
        self.trains = []
        self.committed_at = {}
        self.deferred = None
        self.handshake = None
        self.busy = 0
        self.conv_start = None
        self.first_return = None
        self.conv_floor = None
        self.queue_one = None
        self.pending_faults = {}
        self.picks = collections.Counter()
        self.unknown_counters = set()
        self.stats_mask = 0
        self.ind_known = (1 << 64) - 1
        self.queue_unknown_until = RESET_SYNC_BUNCHES + 2
        self.pins = {name: [(RESET_SYNC_BUNCHES, 0)] for name in PINS}
        self.stats = Statistics()
        self.stats_table = None
        self.timeline = SigTimeline("train", TRAIN_REGISTERS, I2C_TIMING)
        self.timeline.initial_table = table_image(self.ped)

    def pin(self, name, bunch, level):
        """From this bunch on, after PIN_SLACK bunch clocks, the output holds this level (None: unknown)."""
        self.pins[name].append((bunch, level))

    # Registers

    def get_reg(self, name):
        addr, nbytes, width, _reset, _access = REG[name]
        return int.from_bytes(self.regs[addr:addr + nbytes], "little") & ((1 << width) - 1)

    def set_reg(self, name, value):
        addr, nbytes, width, _reset, _access = REG[name]
        self.regs[addr:addr + nbytes] = (value & ((1 << width) - 1)).to_bytes(nbytes, "little")

    def load_shadows(self):
        self.shadow = {name: self.get_reg(name) for name in SHADOWED}
        self.shadow["DEPTH"] = min(COLUMNS, max(4, self.shadow["DEPTH"]))
        self.shadow["CH_MASK"] &= (1 << CHANNELS) - 1

    def snapshot(self):
        return {
            "ch_mask": self.get_reg("CH_MASK") & ((1 << CHANNELS) - 1),
            "res": min(12, max(8, self.get_reg("RESOLUTION"))),
            "ramp_reset": max(1, self.get_reg("RAMP_RESET")),
            "ramp_settle": self.get_reg("RAMP_SETTLE"),
            "ped_sub": self.get_reg("PED_CTRL") & 3,
            "ped_sup": (self.get_reg("PED_CTRL") >> 2) & 3,
            "gain_mode": self.get_reg("GAIN_CTRL") & 3,
            "gain_switch": self.get_reg("GAIN_CTRL") >> 4,
        }

    def count(self, name, amount=1):
        width = REG[name][2]
        self.counters[name] = min((1 << width) - 1, self.counters[name] + amount)

    def write(self, bunch, address, nbytes, value, start=None):
        soft_reset = 0
        indirect = 0
        for name, byte in store_write(self.regs, address, nbytes, value):
            if name == "SOFT_RESET":
                soft_reset |= byte & 3
            elif name == "IND_CMD":
                indirect |= byte & 3
            elif REG[name][4] == "WC":
                self.counters[name] = 0
                self.unknown_counters.discard(name)
        if indirect:
            self.indirect(bunch, indirect, start, nbytes)
        if soft_reset:
            self.soft_reset(bunch, "bunch" if soft_reset & 1 else "core")

    def indirect(self, bunch, command, start=None, nbytes=0):
        """An indirect access, served at once, and the part of IND_DATA that the model then knows."""
        target, index = self.get_reg("IND_ADDR") >> 12, self.get_reg("IND_ADDR") & 0xFFF
        data = self.get_reg("IND_DATA")
        channels = (1 << CHANNELS) - 1
        everything = (1 << 64) - 1
        if command == 2 and target == 0 and index < 2 * CHANNELS:
            self.ped[index] = data
            stop = bunch if start is None else start + i2c_write_stop(nbytes)
            wait = INDIRECT_WAIT_BUNCHES if self.phase == CONVERSION else STOP_DETECT_BUNCHES
            self.timeline.table_change(stop, stop + wait, table_image(self.ped), True)
        elif command == 2 and target == 2 and index == 0:
            self.stats_control(bunch, data)
        elif command == 2 and target == 2 and index == 1:
            # The mask keeps one bit per channel of the build
            self.stats_mask = data & channels
        elif command != 2 and target == 2 and index == 1:
            self.set_reg("IND_DATA", self.stats_mask)
            self.ind_known = everything
        elif command != 2 and target == 2 and index == 2:
            # The unfilled buckets are not modelled, but the bits above the channels read 0
            self.set_reg("IND_DATA", 0)
            self.ind_known = everything & ~channels
        elif command == 2:
            self.model.note(f"bunch {bunch}: chip {self.index} indirect write to target {target} not modelled")
        else:
            self.ind_known = 0
            self.model.note(f"bunch {bunch}: chip {self.index} indirect read of target {target} not modelled")

    def stats_control(self, bunch, data):
        """Statistics control write: K and the gain while no run is busy, the start, or an abort."""
        stats = self.stats
        if stats.busy:
            if data >> 9 & 1:
                self.model.note(f"bunch {bunch}: chip {self.index} statistics abort not modelled", ambiguous=True)
            return
        stats.k = min(STATS_K_MAX, max(STATS_K_MIN, data & 0xF))
        stats.gain = data >> 4 & 1
        if data >> 8 & 1:
            stats.mask = self.stats_mask
            stats.start(self.core_cfg["res"])
            self.model.note(f"bunch {bunch}: chip {self.index} statistics run starts, K {stats.k}, gain {stats.gain}")

    def finish_statistics(self, bunch):
        """Finalize the full buckets into the train build's table of 2 x 36 entries."""
        table = [0] * (2 * STATS_TABLE_CHANNELS)
        for index, entry in enumerate(self.ped):
            table[index // CHANNELS * STATS_TABLE_CHANNELS + index % CHANNELS] = entry
        self.stats.finish(table)
        for index in range(2 * CHANNELS):
            self.ped[index] = table[index // CHANNELS * STATS_TABLE_CHANNELS + index % CHANNELS]
        self.stats_table = table_image(self.ped)
        self.model.note(f"bunch {bunch}: chip {self.index} statistics run ends, unfilled "
                        f"{self.stats.unfilled:09x}")

    def read(self, address, nbytes):
        value = mask = 0
        for index in range(nbytes):
            addr = (address + index) & 0xFF
            name = REG_AT.get(addr)
            byte, known = 0, 0xFF
            if addr in STATUS_REGISTERS:
                field = self.status_value(STATUS_REGISTERS[addr])
                byte, known = (0, 0) if field is None else (field, 0xFF)
            elif name == "STATUS":
                # TRAIN_PHASE, with SRESET and CORE_RESET low outside a handshake
                byte, known = int(self.phase not in (IDLE, DONE)) << 4, 0x1C
            elif name == "IND_DATA":
                shift = 8 * (addr - REG[name][0])
                byte, known = (self.get_reg(name) >> shift) & 0xFF, (self.ind_known >> shift) & 0xFF
            elif sig_address(addr):
                # The signature timeline gives these bytes once the run is over
                byte, known = 0, 0
            elif name is not None:
                field = self.read_value(name)
                if field is None:
                    known = 0
                else:
                    byte = (field >> (8 * (addr - REG[name][0]))) & 0xFF
            value |= byte << (8 * index)
            mask |= known << (8 * index)
        return value, mask

    def read_value(self, name):
        if name in self.unknown_counters:
            return None
        if self.converting() and self.pending_faults.get(CONVERSION_COUNTERS.get(name)):
            return None
        if name in self.counters:
            return self.counters[name] if name in TRAIN_COUNTERS else None
        if name == "EVENT_COUNT":
            return self.train_counter
        if name in ("SOFT_RESET", "IND_CMD", "AUTOMASK", "ORBIT"):
            return 0
        if name in ("BCID", "STATUS", "IND_STATUS", "IND_DATA"):
            return None
        return self.get_reg(name)

    def converting(self):
        """The core converts this chip's train event at a time the model does not know."""
        return self.phase == CONVERSION and self.model.bunch >= self.conv_start

    def converting_before(self, bunch):
        return self.converting() and self.model.bunch < bunch - MARGIN

    def in_handshake(self):
        return self.handshake is not None and self.handshake[0] <= self.model.bunch <= self.handshake[1] + 2

    def status_value(self, name):
        """FREE_COLUMNS, AQ_LEVEL or TRAIN_PHASE as the model knows it now, or None."""
        if name == "TRAIN_PHASE":
            return None if self.converting() and not self.converting_before(self.conv_floor) else self.phase
        if name == "AQ_LEVEL":
            # The queue holds a CONFIG entry for one bunch clock after a boundary or a bunch soft reset, and the
            # train's EVENT entry until its last COLUMN entry has entered the crossing
            one = self.queue_one
            if one and self.converting() and one[0] + MARGIN <= self.model.bunch < one[1] - MARGIN:
                return 1
            if self.converting() or self.in_handshake() or self.model.bunch <= self.queue_unknown_until:
                return None
            return 0
        if self.in_handshake() or self.converting() and not self.converting_before(self.first_return):
            return None
        if self.phase in (ACQUISITION, CONVERSION):
            return bin(self.free & ((1 << self.shadow["DEPTH"]) - 1)).count("1")
        return self.shadow["DEPTH"]

    # Stored values

    def stored(self, bunch, channel):
        """High-gain, low-gain and time samples of one cell, each with its delay."""
        values = self.amem.get(bunch)
        if values and channel in values:
            return values[channel]
        for start, cell in reversed(self.amdef[channel]):
            if start <= bunch:
                return cell
        return (0.0, 0.5, 0.0, 0.5, 0.0, 0.5)

    def compared(self, column, channel):
        """Samples that the charge run compares: both in a dual mode, else the one the gain bit chose."""
        high, high_delay, low, low_delay, _time, _time_delay = self.stored(column["bunch"], channel)
        if self.core_cfg["gain_mode"] != GAIN_EXTERNAL:
            return [(high, high_delay), (low, low_delay)]
        if (column["gain"] >> channel) & 1:
            return [(high, high_delay)]
        return [(low, low_delay)]

    # Handshake edges

    def wrong(self, bunch, what):
        self.count("CNT_WRONG_PHASE")
        self.model.note(f"bunch {bunch}: chip {self.index} {what} in {PHASE_NAMES[self.phase]}, counted")

    def acq_edge(self, bunch, level):
        if level:
            if self.phase not in (IDLE, DONE):
                self.wrong(bunch, "rise of start-acquisition")
                return
            stop, near = self.model.open_transaction(bunch)
            if near and not self.boundary_settled(bunch, stop):
                self.model.note(f"bunch {bunch}: phase boundary at the edge of an I2C transaction", ambiguous=True)
            if stop is None:
                self.load_shadows()
                self.core_cfg = self.snapshot()
                self.timeline.boundary(bunch, bunch)
            else:
                self.deferred = stop
                self.model.note(f"bunch {bunch}: chip {self.index} boundary inside an I2C transaction, "
                                f"applied after its STOP at bunch {stop}")
            self.phase = ACQUISITION
            self.queue_unknown_until = bunch + 2
            self.pin("pwr_analog", bunch, 1)
            self.rise = bunch
            self.acquiring_from = bunch + self.shadow["FE_SETTLE"]
            self.acq_fall = None
            self.free = (1 << COLUMNS) - 1
            self.selected = {}
            self.committed = []
            self.saturated = False
            self.saturated_other = False
            self.map = None
            self.map_lost = False
        else:
            if self.phase != ACQUISITION or self.acq_fall is not None:
                self.wrong(bunch, "fall of start-acquisition")
                return
            self.acq_fall = bunch
            self.pin("pwr_analog", bunch, 0)

    def boundary_settled(self, bunch, stop):
        """Loading the shadows now or at the STOP gives the values already in force."""
        shadow, core_cfg = dict(self.shadow), dict(self.core_cfg)
        self.load_shadows()
        settled = self.shadow == shadow and self.snapshot() == core_cfg
        self.shadow = shadow
        return settled and not self.model.writes_between(self.index, bunch, stop)

    def conv_edge(self, bunch, acq_level):
        if self.phase != ACQUISITION or acq_level:
            self.wrong(bunch, "fall of start-conversion")
            return
        # A hit in a bunch not yet decided would join the map after the model has built it
        undecided = range(bunch - CAPTURE_DELAY, self.acq_fall + CAPTURE_DELAY) if self.acq_fall is not None else ()
        if any(self.hits.get(later, 0) & ~self.shadow["CH_MASK"] & ((1 << CHANNELS) - 1) for later in undecided):
            self.model.note(f"bunch {bunch}: chip {self.index} conversion starts before a bunch with a hit after "
                            "the fall of start-acquisition is decided", ambiguous=True)
        self.phase = CONVERSION
        self.conv_fall = bunch
        self.pin("pwr_adc", bunch, 1)
        number = self.train_counter
        self.train_counter = (self.train_counter + 1) % COUNT_MOD
        self.last_train = number % TRAIN_MOD
        start = bunch + self.shadow["ADC_SETTLE"]
        self.conv_start = start
        self.pin("pwr_adc", start + 1, None)
        self.pin("chip_sat", start, None)
        cycles = sum(column_cycles(self.core_cfg["res"], CHANNELS - bin(self.core_cfg["ch_mask"]).count("1"),
                                   self.core_cfg["ramp_reset"], self.core_cfg["ramp_settle"])
                     for _column in self.committed)
        self.conv_end = start + 4 + int(math.ceil(cycles / CORE_PER_BUNCH))
        self.wait_for_drop(number % TRAIN_MOD)
        floors = list(itertools.accumulate(self.column_floor(column) / CORE_PER_BUNCH for column in self.committed))
        self.first_return = start + int(floors[0]) if floors else start
        self.conv_floor = start + int(floors[-1]) if floors else start

        # The last COLUMN entry enters the crossing once column `held` has ended its time run, before its
        # channels leave
        held = len(self.committed) - STREAM_DEPTH - CORE_HELD
        enabled = CHANNELS - bin(self.core_cfg["ch_mask"]).count("1")
        self.queue_one = (start, start + int(floors[held - 1] - enabled / CORE_PER_BUNCH)) if held > 0 else None
        self.map = self.build_map(number % TRAIN_MOD)
        self.pending_faults = dict(self.map["faults"])
        self.sreset_flag = False
        self.trains.append(self.map)

    def wait_for_drop(self, number):
        """CONVERSION ends only once the rest of a cut map has been dropped."""
        if self.drop is None or self.drop[1] + DROP_TO_END_BUNCHES <= self.conv_end:
            return
        earliest, latest = self.drop

        # Count the wait only when the drop surely outlasts the latest end of the conversion on its own. A drop
        # lasts 24 bunch clocks at most, so MARGIN would leave no case that waits.
        if earliest > self.conv_end:
            self.drop_waits.append((number, earliest, latest))
        self.model.note(f"chip {self.index} train {number}: conversion ends once the cut map is dropped, "
                        f"between bunches {earliest} and {latest}")
        self.conv_end = latest + DROP_TO_END_BUNCHES

    def column_floor(self, column):
        """Core cycles that a column takes at least: both runs last until the latest enabled comparator fires."""
        cfg = self.core_cfg
        full = (1 << cfg["res"]) - 1
        cycles = 2 * (cfg["ramp_reset"] + cfg["ramp_settle"])
        enabled = [channel for channel in range(CHANNELS) if not (cfg["ch_mask"] >> channel) & 1]
        scale = 1 << (12 - cfg["res"])
        charge = [sample for channel in enabled for sample in self.compared(column, channel)]
        time = [self.stored(column["bunch"], channel)[4:] for channel in enabled]
        for samples in (charge, time):
            fires = [max(0.0, value / scale + delay) for value, delay in samples]
            cycles += min(full, int(max(fires, default=0.0)))
        return cycles + len(enabled)

    def end_conversion(self, bunch):
        """The core has reported the end of the train event by this bunch."""
        if self.stats_table is not None:
            # The finalization writes the table at a time of the conversion the model does not know
            self.timeline.table_change(self.conv_start, bunch, self.stats_table, True)
            self.stats_table = None
        self.phase = CONVERTED
        self.drop = None
        self.pin("pwr_adc", bunch, 0)
        self.pin("chip_sat", bunch, 0)
        for name, flag in CONVERSION_COUNTERS.items():
            self.count(name, self.pending_faults.get(flag, 0))
        self.pending_faults = {}

    def ecr(self):
        self.train_counter = 0

    # Capture

    def acquiring(self, bunch):
        return (self.phase == ACQUISITION and self.acquiring_from is not None and bunch >= self.acquiring_from
                and (self.acq_fall is None or bunch < self.acq_fall))

    def opened(self, bunch):
        """A bunch gets a column with the acquisition level of two bunches earlier."""
        return self.acquiring(bunch - CAPTURE_DELAY)

    def capture_edge(self, bunch):
        """Edge that starts this bunch: decide bunch - 2, then select a column for this bunch."""
        depth = self.shadow["DEPTH"]
        depth_mask = (1 << depth) - 1
        decided = bunch - 2
        self.busy_edge(decided)
        if self.handshake and self.handshake[0] - 2 <= decided <= self.handshake[1] and self.hits.get(decided):
            self.model.note(f"bunch {decided}: chip {self.index} hit during a soft-reset handshake", ambiguous=True)
        if self.opened(decided) or decided in self.selected:
            valid = self.hits.pop(decided, 0) & ~self.shadow["CH_MASK"] & ((1 << CHANNELS) - 1)
            vetoed = decided + 1 in self.vetoes
            col = self.selected.pop(decided, None)
            if col is not None:
                if valid and not vetoed:
                    self.commit(decided, col, valid)
                else:
                    self.free |= 1 << col
            elif valid and not vetoed:
                if len(self.committed) >= depth:
                    self.count("CNT_DROPPED_HITS")
                else:
                    self.count("CNT_BLIND")
                if self.all_committed_at(decided) != (len(self.committed) >= depth):
                    self.model.note(f"bunch {decided}: chip {self.index} blind or dropped depends on the edge",
                                    ambiguous=True)
        before = bin(self.free & depth_mask).count("1")
        if self.opened(bunch):
            available = self.free & depth_mask
            if available:
                col = (available & -available).bit_length() - 1
                self.free &= ~(1 << col)
                self.selected[bunch] = col
        after = bin(self.free & depth_mask).count("1")
        if self.opened(bunch):
            self.committed_at[bunch] = len(self.committed) >= depth
            if after < 2 and not self.saturated:
                self.pin("chip_sat", bunch + 1, 1)
            self.saturated |= after < 2
            self.saturated_other |= before < 2
        self.hits.pop(bunch - 8, None)
        self.gain_at.pop(bunch - 8, None)

    def busy_edge(self, decided):
        """o_busy rises for the first acquired bunch with a valid hit, captured or not, vetoed or not."""
        if self.busy or not self.acquiring(decided):
            return
        if self.hits.get(decided, 0) & ~self.shadow["CH_MASK"] & ((1 << CHANNELS) - 1):
            self.pin("busy", decided, 1)
            self.busy = 1

    def all_committed_at(self, bunch):
        return self.committed_at.get(bunch, False)

    def commit(self, bunch, col, valid):
        offset = bunch - self.acquiring_from
        bcid = offset % BCID_MOD
        wrap = (offset // BCID_MOD) % WRAP_MOD
        gain = self.gain_at.get(bunch, self.gain_level)
        self.committed.append({"bunch": bunch, "col": col, "bcid": bcid, "wrap": wrap, "hit": valid, "gain": gain})

    # Map

    def pick(self, column, channel):
        """Gain, charge code and charge-run flags of one drained channel, by the mode of the train."""
        cfg = self.core_cfg
        res = cfg["res"]
        samples = self.compared(column, channel)
        for value, _delay in samples:
            if near_full_scale(value, res):
                self.model.note(f"chip {self.index} bunch {column['bunch']} channel {channel}: "
                                "stored value near full scale, timeout undecided", ambiguous=True)

        # In EXTERNAL the one sample compared stands for the gain its bit chose
        codes = [convert(value, delay, res) for value, delay in samples]
        high, low = codes[0], codes[-1]
        if cfg["gain_mode"] == GAIN_AUTO:
            if high[1] == "timeout":
                self.picks["AUTO high-gain timeout"] += 1
            elif abs(high[0] - cfg["gain_switch"]) <= 1 << (12 - res):
                self.model.note(f"chip {self.index} bunch {column['bunch']} channel {channel}: high-gain code "
                                f"{high[0]} within one LSB of SWITCH {cfg['gain_switch']}")
        return pick_gain(cfg["gain_mode"], cfg["gain_switch"], (column["gain"] >> channel) & 1, high, low)

    def build_map(self, number):
        cfg = self.core_cfg
        res = cfg["res"]
        mode = cfg["gain_mode"] << MODE_SHIFT
        if self.saturated != self.saturated_other:
            self.model.note(f"chip {self.index} train {number}: saturation depends on the edge", ambiguous=True)
        words = [(column["wrap"] << 12) | column["bcid"] for column in self.committed]
        hits = 0
        faults = {"timeout": 0, "stuck": 0, "stale": 0, "gain_low": 0}
        for column in self.committed:
            times, charges = [], []
            flags = set()
            for channel in range(CHANNELS):
                if (cfg["ch_mask"] >> channel) & 1:
                    times.append(mode)
                    charges.append(mode)
                    continue
                gain, charge, charge_flags = self.pick(column, channel)
                if self.stats.busy:
                    if cfg["gain_mode"] != GAIN_EXTERNAL:
                        self.model.note(f"chip {self.index}: statistics in a dual mode not modelled", ambiguous=True)
                    self.stats.add(channel, gain, charge)
                self.picks[f"{MODE_NAMES[cfg['gain_mode']]} {'high' if gain else 'low'}"] += 1
                _high, _high_delay, _low, _low_delay, t, dt = self.stored(column["bunch"], channel)
                time_code, time_flag = convert(t, dt, res)
                flags.update(charge_flags)
                if time_flag:
                    flags.add(time_flag)
                if near_full_scale(t, res):
                    self.model.note(f"chip {self.index} bunch {column['bunch']} channel {channel}: "
                                    "stored value near full scale, timeout undecided", ambiguous=True)
                if cfg["gain_mode"] == GAIN_AUTO and gain == LOW_GAIN:
                    faults["gain_low"] += 1
                hit = (column["hit"] >> channel) & 1
                written = charge
                subtract = (cfg["ped_sub"] >> gain) & 1
                suppress = (cfg["ped_sup"] >> gain) & 1
                if subtract or suppress:
                    entry = self.ped[gain * CHANNELS + channel]
                    if entry >> 61 not in (7, res - 8):
                        flags.add("stale")
                    ped = (entry >> 32) & 0xFFFF
                    thr = entry & 0xFFFF
                    if suppress and abs(16 * charge - thr) < 32:
                        self.model.note(f"chip {self.index} bunch {column['bunch']} channel {channel}: "
                                        "charge within two LSB of its threshold", ambiguous=True)
                    if subtract:
                        written = (max(0, 16 * charge - ped) + 8) >> 4
                    if suppress and 16 * charge <= thr:
                        times.append(mode | (gain << 12))
                        charges.append(mode | (gain << 12))
                        continue
                hits += hit
                times.append(mode | (hit << 13) | (gain << 12) | time_code)
                charges.append(mode | (hit << 13) | (gain << 12) | written)
            words.extend(times)
            words.extend(charges)
            self.columns_file.append((number, column["bunch"], res, cfg["gain_mode"]))
            if self.stats.busy and self.stats.complete():
                self.finish_statistics(self.model.bunch)
            for flag in flags:
                faults[flag] += 1
        eoe = EOE_MARKER | (int(self.sreset_flag) << 25) | (int(self.saturated) << 24) | (hits << 14) | number
        if faults["timeout"] or faults["stuck"]:
            eoe |= CONV_FAULT
        if faults["stale"]:
            eoe |= PED_STALE
        return {"number": number, "columns": list(self.committed), "words": words, "eoe": eoe, "res": res,
                "hits": hits, "saturated": self.saturated, "faults": faults}

    # Resets

    def soft_reset(self, bunch, kind):
        """Soft reset whose STOP is in this bunch; its handshake ends SRESET_BUNCHES later at the latest."""
        last = bunch + SRESET_BUNCHES
        if kind == "core":
            self.timeline.core_reset(bunch, last)
        self.model.note(f"bunch {bunch}: chip {self.index} {kind} soft reset in {PHASE_NAMES[self.phase]}, "
                        f"handshake over by bunch {last}")
        self.sreset_flag = True
        self.handshake = (bunch, last)

        # The reset clears the FIFO, which ends the dropping of a cut map
        if self.drop is not None:
            self.drop = (min(self.drop[0], bunch), min(self.drop[1], last))
        if self.phase == ACQUISITION and kind == "bunch":
            # The column manager frees every column, and the train goes on without them
            self.free = (1 << COLUMNS) - 1
            self.selected = {}
            self.committed = []
        if self.phase == CONVERSION and bunch - 2 <= self.conv_start + 4 and last >= self.conv_start - 1:
            self.model.note(f"bunch {bunch}: chip {self.index} soft reset near the start of the train event",
                            ambiguous=True)
        if self.phase == CONVERSION:
            # Columns converted before the reset are counted, the rest never are; a conversion still waiting for
            # ADC_SETTLE counts nothing
            if last < self.conv_start:
                self.pending_faults = {}
            self.unknown_counters.update(name for name, flag in CONVERSION_COUNTERS.items()
                                         if self.pending_faults.get(flag))
            self.pending_faults = {}
        if self.phase in (CONVERSION, CONVERTED):
            self.phase = CONVERTED
            self.map_lost = True
            self.map = None
            for name in ("pwr_adc", "chip_sat"):
                self.pins[name] = [(at, level) for at, level in self.pins[name] if at < bunch]
                self.pin(name, bunch, None)
                self.pin(name, last + 1, 0)
        elif self.phase == READOUT:
            self.model.cut_record(self, bunch, last)

    # Chain

    def take_token(self, bunch):
        """Record sent for a token arriving in this bunch; the map counts only once converted."""
        if self.handshake and self.handshake[0] <= bunch <= self.handshake[1] + 2:
            self.model.note(f"bunch {bunch}: chip {self.index} token during a soft-reset handshake", ambiguous=True)
        if self.phase == CONVERSION and self.conv_start < bunch < self.conv_end + MARGIN:
            self.model.note(f"bunch {bunch}: chip {self.index} token near the end of conversion", ambiguous=True)
        if self.phase == CONVERSION and bunch >= self.conv_end + MARGIN:
            self.end_conversion(bunch)
        if self.phase == CONVERTED and self.map is not None:
            record = Record(self.index, self.chip_id, self.map["columns"], self.map["words"], self.map["eoe"],
                            self.map["res"], f"train {self.map['number']}")
            record.readout = True
            self.phase = READOUT
            self.map = None
            limit = self.shadow["HOLD_LIMIT"]
            fit = hold_words(limit)
            if record.cut(fit, fit, 0):
                record.counts.append("CNT_TRUNCATED")
                record.note += f", cut by the hold limit {limit}"
                self.drop_rest(bunch, record, fit)
            return record
        eoe = EOE_MARKER | NO_MAP | (int(self.map_lost) * SOFT_RESET) | self.last_train
        record = Record(self.index, self.chip_id, [], [], eoe, 12, f"no map in {PHASE_NAMES[self.phase]}")
        if self.map_lost:
            record.counts.append("CNT_SRESET_LOST")
        if self.phase == CONVERTED:
            self.phase = READOUT
            record.readout = True
        return record

    def drop_rest(self, bunch, record, sent):
        """First and last bunch in which the dropping of the words a cut record left out can end.

        From the edge after the release of the line the chip drops one word per bunch clock up to eof. The core
        puts eof behind the words it has already issued, so at most DROP_BUNCHES words are dropped. The full
        uplink FIFO is dropped at least, unless fewer words are left beyond those the reader holds ahead.
        """
        left = len(record.words) - sent
        fewest = max(0, min(left - READ_AHEAD_WORDS, UPLINK_FIFO_WORDS))
        self.drop_words = (fewest, min(left + 1, DROP_BUNCHES))
        self.retime_drop(bunch + TOKEN_TO_FIRST_BIT + record.bits(), bunch + TOKEN_TO_FIRST_BIT + record.bits())

    def retime_drop(self, first, last):
        """Place the drop after a release of the line between these bunches."""
        self.drop = (first + self.drop_words[0], last + self.drop_words[1])
        self.drop_release = last


# Model of the chain


class TrainModel:
    def __init__(self, stim):
        self.stim = stim
        self.chips = [Chip(self, index, stim.chip_id[index]) for index in range(stim.chips)]
        self.notes = []
        self.ambiguous = []
        self.records = []
        self.read_results = []
        self.acq_level = 0
        self.conv_level = 1
        self.chain = None
        self.holder = None
        self.open_transactions = []
        self.write_times = []
        self.pin_levels = (0, 1)
        self.readouts = 0
        self.bunch = 0
        self.ranges = []
        self.timeline_reads = []
        self.first_wait = None

    def note(self, text, ambiguous=False):
        self.notes.append(text)
        if ambiguous:
            self.ambiguous.append(text)

    def signature_lines(self, bunch, lines):
        """Upsets, flips and deposits of this bunch, each at its offset into the bunch."""
        for line in lines:
            key = line[0]
            if key not in ("upset", "pedflip", "walkflip", "msgflip", "setcount"):
                continue
            chip = self.chips[line[1]]
            timeline = chip.timeline
            if key == "upset":
                _key, _chip, target, bit, copies = line
                effect = None
                if bin(copies).count("1") > 1 and target in REGISTER_TARGETS:
                    address, mask = REG[target][0] + bit // 8, 1 << (bit % 8)
                    chip.regs[address] ^= mask
                    effect = ("register", address, mask)
                elif bin(copies).count("1") > 1:
                    effect = ("shadow", (target, bit))
                timeline.upset(bunch, "reg" if target in REGISTER_TARGETS else "shadow", effect)
            elif key == "pedflip":
                chip.ped[line[2]] ^= 1 << line[3]
                timeline.table_change(bunch, bunch, table_image(chip.ped), False)
            elif key == "walkflip":
                timeline.walker_flip(bunch, line[2])
            elif key == "msgflip":
                timeline.message_flip(bunch, line[2])
            else:
                timeline.deposit(bunch, line[2], line[3])

    def predict_signatures(self):
        """Merge the timeline's bytes of the feature into the reads, and keep the pass-count ranges."""
        predictions = {}
        for chip in self.chips:
            chip.timeline.end = self.stim.end
            predictions[chip.index] = chip.timeline.predict()
            for note in chip.timeline.notes:
                self.note(f"chip {chip.index}: {note}")
            for name, value in predictions[chip.index][2].items():
                if name in SIG_COUNTERS:
                    chip.counters[name] = value
        for chip, position, result in self.timeline_reads:
            reads, ranges, _final = predictions[chip]
            reader, start, address, nbytes, value, mask = self.read_results[result]
            if position in reads:
                value |= reads[position][0]
                mask |= reads[position][1]
                self.read_results[result] = (reader, start, address, nbytes, value, mask)
            for _position, index, low, span in (item for item in ranges if item[0] == position):
                if self.first_wait is not None and start + index * 9 * I2C_BIT_BUNCHES > self.first_wait:
                    # The stimulus held for a time the model does not know, so the count is not known
                    self.note(f"bunch {start}: chip {chip} pass count at {address + index:02x} after a wait, "
                              "not compared")
                    continue
                self.ranges.append((chip, start, (address + index) & 0xFF, low, span))

    def sample_read(self, read, bunch):
        """The chip fetches each byte of a read inside its window, so the byte must hold there."""
        _key, chip, address, nbytes, _span = read["line"]
        value, mask = self.chips[chip].read(address, nbytes)
        for index, (first, last) in enumerate(read["windows"]):
            if not first <= bunch <= last:
                continue
            seen = ((value >> (8 * index)) & 0xFF, (mask >> (8 * index)) & 0xFF)
            if read["bytes"][index] is None:
                read["bytes"][index] = seen
            elif seen != read["bytes"][index] and not read.get("varies"):
                read["varies"] = True
                self.note(f"bunch {read['start']}: read of chip {chip} register {address + index:02x} changes while "
                          f"it is fetched (bunch {bunch})", ambiguous=True)
        if bunch == read["last"]:
            value = sum(byte << (8 * index) for index, (byte, _known) in enumerate(read["bytes"]))
            mask = sum(known << (8 * index) for index, (_byte, known) in enumerate(read["bytes"]))
            if "position" in read:
                self.timeline_reads.append((chip, read["position"], len(self.read_results)))
            self.read_results.append((chip, read["start"], address, nbytes, value, mask))

    def open_transaction(self, bunch):
        """STOP bunch of the I2C transaction open at this bunch, if any, and whether the bunch is near its edges."""
        spans = [(start, stop) for start, stop in self.open_transactions if start <= bunch <= stop]
        if not spans:
            return None, False
        near = any(min(bunch - start, stop - bunch) < 4 for start, stop in spans)
        return max(stop for _start, stop in spans), near

    def writes_between(self, chip, first, last):
        return any(first <= bunch <= last for bunch, index in self.write_times if index == chip)

    # Chain progress

    def start_chain(self, bunch):
        if self.chain is not None:
            self.note(f"bunch {bunch}: token while the chain is busy", ambiguous=True)
            return
        self.chain = {"next": 0, "at": bunch, "exact": True}
        for chip in self.chips:
            if chip.drop is not None and chip.drop[0] > bunch:
                chip.drop_chains.append(bunch)
                self.note(f"bunch {bunch}: token while chip {chip.index} still drops the rest of a cut map")

    def step_chain(self, bunch, force_to=None):
        """Pass the token along the chain up to this bunch (or up to a chip, or to the end)."""
        chain = self.chain
        while chain is not None:
            holder = self.holder
            if holder is not None:
                chip, record, end = holder
                if force_to is None and (end is None or bunch < end):
                    return
                if force_to == chip.index:
                    return
                chip.phase = DONE if chip.phase == READOUT else chip.phase
                names = ["pwr_link", "busy"] if record.readout else ["pwr_link"]
                for name in names:
                    if force_to is None:
                        chip.pin(name, end - 1, 0)
                    else:
                        # The stimulus holds at the bunch before its wait line meanwhile
                        chip.pin(name, bunch - 1, None)
                        chip.pin(name, bunch, 0)
                if record.readout:
                    chip.busy = 0
                # The counts of a record reach the counters as the chip releases the line
                for name in record.counts:
                    chip.count(name)
                self.holder = None
                chain["at"] = end if end is not None else bunch
                chain["next"] = chip.index + 1
                if chain["next"] >= len(self.chips):
                    self.chain = None
                    self.readouts += 1
                    return
                continue
            index = chain["next"]
            if force_to is not None and force_to != "all" and index > force_to:
                return
            if force_to is None and bunch < chain["at"]:
                return
            chip = self.chips[index]
            at = chain["at"] if force_to is None else bunch
            record = chip.take_token(at)
            record.token = at
            timed = force_to is None and chain["exact"]
            record.first_bit = at + TOKEN_TO_FIRST_BIT if timed else None
            chip.pin("pwr_link", at if timed else bunch - 1, 1 if timed else None)
            self.records.append(record)
            end = record.first_bit + record.bits() + LAST_BIT_TO_NEXT_TOKEN if timed else None
            self.holder = [chip, record, end if chain["exact"] else None]
            if force_to is not None and force_to != "all" and index == force_to:
                return

    def cut_record(self, chip, bunch, last):
        """Close the record after the word in progress when the soft reset of bunch to last reaches the chip."""
        holder = self.holder
        if holder is None or holder[0] is not chip:
            self.note(f"bunch {bunch}: chip {chip.index} in READOUT without the token", ambiguous=True)
            return
        record = holder[1]
        if record.first_bit is None:
            self.note(f"bunch {bunch}: chip {chip.index} record cut at a place the model cannot time", ambiguous=True)
            return
        eoe_start = record.first_bit + HEADER_BITS + WORD_BITS * record.cut_high
        if bunch >= eoe_start:
            self.note(f"bunch {bunch}: soft reset after chip {chip.index}'s end-of-event word started, no effect")
            return
        if last + 1 + MARGIN > eoe_start:
            self.note(f"bunch {bunch}: soft reset near the end of chip {chip.index}'s map words", ambiguous=True)

        def sent(edge):
            started = -(-(edge - record.first_bit - HEADER_BITS) // WORD_BITS)
            return min(record.cut_high, max(0, started))

        truncated = record.eoe & TRUNCATED
        if record.cut(sent(bunch), sent(last + 1), SOFT_RESET) and not truncated:
            record.counts.append("CNT_TRUNCATED")
        record.note += ", closed by a soft reset"

        # The token then moves on at a time the model does not know
        for later in self.chips[chip.index:]:
            later.pin("pwr_link", bunch, None)
            later.pin("busy", bunch, None)
        holder[2] = None
        self.chain["exact"] = False

    def check_chain_margin(self, bunch, what):
        holder = self.holder
        if holder is None:
            return
        if holder[2] is None:
            self.note(f"bunch {bunch}: {what} while the chain timing is unknown", ambiguous=True)
        elif abs(bunch - holder[2]) < MARGIN or abs(bunch - holder[1].token) < MARGIN:
            self.note(f"bunch {bunch}: {what} within {MARGIN} bunches of a token", ambiguous=True)

    # Main loop

    def run(self):
        stim = self.stim
        lines = collections.defaultdict(list)
        for bunch, line in stim.lines:
            lines[bunch].append(line)
        writes_at = collections.defaultdict(list)
        reads = []
        waits = [bunch for bunch, line in stim.lines if line[0] == "wait"]
        for bunch, line in stim.lines:
            if line[0] == "wr":
                # A soft reset acts at the STOP, every other write is taken at the end of its span
                soft_reset = line[2] <= REG["SOFT_RESET"][0] < line[2] + line[3]
                applied = bunch + (i2c_write_stop(line[3]) if soft_reset else line[5])
                writes_at[applied].append((bunch, line))
                self.chips[line[1]].timeline.write(bunch, line[2], line[3], line[4])
                self.write_times.append((applied, line[1]))
                self.open_transactions.append((bunch, bunch + i2c_write_stop(line[3]) + STOP_DETECT_BUNCHES))
            elif line[0] == "rd":
                self.open_transactions.append((bunch, bunch + i2c_read_stop(line[3]) + STOP_DETECT_BUNCHES))
                windows = read_windows(bunch, line[2], line[3])
                first, last = min(window[0] for window in windows), max(window[1] for window in windows)
                reads.append({"start": bunch, "line": line, "first": first, "last": last, "windows": windows,
                              "bytes": [None] * line[3]})
                if any(sig_address((line[2] + index) & 0xFF) for index in range(line[3])):
                    timeline = self.chips[line[1]].timeline
                    reads[-1]["position"] = len(timeline.reads)
                    timeline.read(bunch, line[2], line[3])
                if any(bunch <= wait <= last for wait in waits):
                    self.note(f"bunch {bunch}: read of chip {line[1]} register {line[2]:02x} across a wait line",
                              ambiguous=True)

        for bunch in range(stim.end + 1):
            self.bunch = bunch
            # Register accesses end at their span
            for start, line in writes_at.get(bunch, []):
                _key, chip, address, nbytes, value, _span = line
                self.check_chain_margin(bunch, f"write to chip {chip}")
                self.chips[chip].write(bunch, address, nbytes, value, start)
            for chip in self.chips:
                if chip.deferred == bunch:
                    chip.deferred = None
                    chip.load_shadows()
                    chip.core_cfg = chip.snapshot()
                    chip.timeline.boundary(bunch - STOP_DETECT_BUNCHES, bunch)
                    chip.queue_unknown_until = bunch + 2
            self.signature_lines(bunch, lines.get(bunch, []))
            for read in reads:
                if read["first"] <= bunch <= read["last"]:
                    self.sample_read(read, bunch)

            # Inputs of this bunch
            acq, conv = self.pin_levels
            token = False
            command = 0
            for line in lines.get(bunch, []):
                key = line[0]
                if key == "acq":
                    acq = line[1]
                elif key == "conv":
                    conv = line[1]
                elif key == "fcmd":
                    command = fcmd_decode(line[1])[0]
                elif key == "token":
                    token = True
                elif key == "disc":
                    self.chips[line[1]].hits[bunch] |= 1 << line[2]
                elif key == "gain":
                    chip = self.chips[line[1]]
                    chip.gain_level = line[2]
                elif key == "veto":
                    self.chips[line[1]].vetoes.add(bunch)
                    self.chips[line[1]].count("CNT_VETO")
                elif key == "amdef":
                    self.chips[line[1]].amdef[line[2]].append((bunch, line[3]))
                elif key == "amem":
                    self.chips[line[1]].amem[bunch][line[2]] = line[3]
            for chip in self.chips:
                chip.gain_at[bunch] = chip.gain_level

            # Handshake edges, sampled at the edge that starts the bunch once the reset has passed
            self.pin_levels = (acq, conv)
            if bunch < RESET_SYNC_BUNCHES:
                continue
            for chip in self.chips:
                if acq != self.acq_level:
                    chip.acq_edge(bunch, acq)
                if conv != self.conv_level and not conv:
                    chip.conv_edge(bunch, acq)
                if command == CMD_ECR:
                    chip.ecr()
                chip.capture_edge(bunch)
            self.acq_level, self.conv_level = acq, conv

            # The token and the DAQ's waits
            if token:
                if self.holder is not None and self.holder[0].index == 0:
                    self.chips[0].wrong(bunch, "token while holding the token")
                else:
                    self.start_chain(bunch)
            for line in lines.get(bunch, []):
                if line[0] == "wait":
                    self.wait(bunch, line[1], line[2])
                    self.first_wait = bunch if self.first_wait is None else self.first_wait
            self.step_chain(bunch)
            for chip in self.chips:
                if chip.phase == CONVERSION and bunch >= chip.conv_end + MARGIN:
                    chip.end_conversion(bunch)
        if self.chain is not None:
            self.note("the chain had not finished at the end line", ambiguous=True)
        self.predict_signatures()

    def wait(self, bunch, what, chip_index):
        if what == "conv":
            for chip in self.chips:
                if chip.phase == CONVERSION:
                    if bunch < chip.conv_start + 2:
                        # Saturation rises only when the conversion starts, so the wait may end before it
                        self.note(f"bunch {bunch}: wait for the conversion of chip {chip.index}, which starts at "
                                  f"bunch {chip.conv_start}", ambiguous=True)
                    chip.end_conversion(bunch)
        elif what == "token":
            if self.chain is None:
                self.note(f"bunch {bunch}: wait for a token that is not on its way", ambiguous=True)
                return
            self.step_chain(bunch, force_to=chip_index)
            self.retime_drops(bunch, chip_index)
            self.chain["exact"] = True
            if self.holder is not None:
                record = self.holder[1]
                record.first_bit = bunch - 1
                self.holder[0].pin("pwr_link", bunch, 1)
                self.holder[2] = record.first_bit + record.bits() + LAST_BIT_TO_NEXT_TOKEN
        elif what == "readout":
            if self.chain is not None:
                self.step_chain(bunch, force_to="all")
                self.retime_drops(bunch, len(self.chips))

    def retime_drops(self, bunch, upto):
        """Drops of the records that ended while the stimulus held at this wait.

        The chip before chip `upto` released the line at most WAIT_RESUME_BUNCHES before the stimulus went on.
        Every chip before it released the line at least one no-map record earlier, so its drop is over.
        """
        for chip in self.chips[:upto]:
            if chip.drop is None or chip.drop_release < bunch:
                continue
            if chip.index == upto - 1:
                chip.retime_drop(bunch - WAIT_RESUME_BUNCHES, bunch)
            else:
                chip.drop = (min(chip.drop[0], bunch), min(chip.drop[1], bunch))


# Outputs


def run_model(stim_path):
    stim = TrainStimulus.read(stim_path)
    model = TrainModel(stim)
    model.run()
    return model


def write_outputs(directory, stim_path, model):
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "records.txt"), "w") as handle:
        handle.write("# record chip words cut_low cut_high resolution end_of_event, then one map word per line\n")
        for record in model.records:
            handle.write(f"record {record.chip} {len(record.words)} {record.cut_low} {record.cut_high} "
                         f"{record.resolution} {record.header:04x} {record.eoe:08x}\n")
            for word in record.words:
                handle.write(f"{word:04x}\n")
    for chip in model.chips:
        with open(os.path.join(directory, f"columns_{chip.index}.txt"), "w") as handle:
            for number, bunch, res, mode in chip.columns_file:
                handle.write(f"{number} {bunch} {res} {mode}\n")
    with open(os.path.join(directory, "pins.txt"), "w") as handle:
        handle.write(f"# chip pin bunch level: the level holds from PIN_SLACK ({PIN_SLACK}) bunch clocks after the "
                     "bunch, x unknown\n")
        for chip in model.chips:
            for name in PINS:
                for bunch, level in sorted(chip.pins[name], key=lambda item: item[0]):
                    handle.write(f"{chip.index} {name} {bunch} {'x' if level is None else level}\n")
    with open(os.path.join(directory, "reads.txt"), "w") as handle:
        for chip, start, address, nbytes, value, mask in model.read_results:
            handle.write(f"{chip} {start} {address:02x} {nbytes} {value:0{2 * nbytes}x} {mask:0{2 * nbytes}x}\n")
    with open(os.path.join(directory, "ranges.txt"), "w") as handle:
        handle.write("# chip start address low span: the pass count read at this address lies in low to low + span, "
                     "modulo 256\n")
        for chip, start, address, low, span in model.ranges:
            handle.write(f"{chip} {start} {address:02x} {low} {span}\n")
    with open(os.path.join(directory, "check.txt"), "w") as handle:
        handle.write(f"records {len(model.records)}\n")
        handle.write(f"readouts {model.readouts}\n")
        handle.write(f"end {model.stim.end}\n")
        handle.write(f"drain {model.stim.drain}\n")
    with open(os.path.join(directory, "summary.txt"), "w") as handle:
        handle.write(f"stimulus {stim_path}\n")
        handle.write(f"records {len(model.records)}\n")
        for record in model.records:
            handle.write(f"record chip {record.chip} token {record.token} columns {len(record.columns)} "
                         f"words {record.cut_low}..{record.cut_high} of {len(record.words)} eoe {record.eoe:08x} "
                         f"({record.note})\n")
        for chip in model.chips:
            for name in TRAIN_COUNTERS + SIG_COUNTERS:
                handle.write(f"counter chip {chip.index} {name} {chip.counters[name]}\n")
            handle.write(f"train_counter chip {chip.index} {chip.train_counter}\n")
            for name, count in sorted(chip.picks.items()):
                handle.write(f"picks chip {chip.index} {name} {count}\n")
        for warning in model.stim.warnings:
            handle.write(f"warning {warning}\n")
        for note in model.notes:
            handle.write(f"note {note}\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Gustavia-ROC train-build reference model")
    parser.add_argument("--stim", required=True, help="stimulus file")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args(argv)
    print(f"train model: reading {args.stim}")
    try:
        model = run_model(args.stim)
    except StimulusError as error:
        print(f"train model: FAIL {error}")
        return 1
    write_outputs(args.out, args.stim, model)
    print(f"train model: {len(model.records)} records, {model.readouts} readouts")
    for warning in model.stim.warnings:
        print(f"train model: warning {warning}")
    for text in model.ambiguous:
        print(f"train model: ambiguous {text}")
    print(f"train model: wrote {args.out}")
    return 1 if model.ambiguous or model.stim.warnings else 0


if __name__ == "__main__":
    sys.exit(main())
