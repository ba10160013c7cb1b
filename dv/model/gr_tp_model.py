# Gustavia-ROC trigger-primitive model

import bisect
import collections
import math
import os

BUNCH_NS = 25.0
CORE_NS = 2.604
CHANNELS = 64
CELLS = 4
TOT_MAX = 255
SUM_MAX = 16383
FINAL_AGE = 35
LATENCY_MIN = FINAL_AGE + 3
LATENCY_MAX = 63
START_IDLE = 2
QUEUE_DEPTH = 2
IDLE_WORD = 0x8FFFFFFF
ERROR_BIT = 1 << 31
BCID_FIELD = 7 << 28
CTRL_RESET = 40 << 8

TARGET_TP = 3
THRESHOLD_BASE = 64
SETTINGS_COUNT = 68

ADDRESS_LOST = 0x6E
ADDRESS_MISSING = 0x70

# The discriminator model raises and drops each pulse edge this fraction of a core period after a core clock edge
TOT_PHASE = 0.5

# Edges of the bunch-domain samples are kept this far from a bunch edge
EDGE_MARGIN_NS = 1.0

# A leading edge within this time of a rising bunch edge, on either side, may take either bunch
TAG_WINDOW_NS = CORE_NS

# A leading edge this close to the tagging window is taken as inside it
TAG_MARGIN_NS = 0.3

# Bunches from a boundary command to the first link bunch in which the TP_CTRL shadow is in force
CTRL_DELAY = 2

# Bunches after a mask change at the bunch-domain decision of bunch k in which a closure may see either value
MASK_EITHER = (1.5, 6.5)

# Bunches after the STOP on the pins within which an indirect setting write is taken by the core
SETTING_TAKEN = 13

# Handshake bounds of a soft reset, in bunches after the STOP on the pins
STOP_DETECT = 8
HANDSHAKE = 12

# Bunches from the STOP on the pins to the end of a write's span in the stimulus, at most
WRITE_TAIL = 300

# Core cycles beyond a cell's channel count within which the round robin serves a waiting channel
SERVICE_SLACK = 16


class TpError(Exception):
    pass


def write_line(handle, t, described, words, group):
    listed = " ".join(f"{word:08x}" for word in words)
    handle.write(f"{t} {described} {len(words)} {listed} {'-' if group is None else group}\n")


def follows(last, t, described, words, group):
    """Whether a line continues a span of empty data words: next bunch, next BCID, no sums."""
    bcid = ((last[2][0] >> 28) + 1) & 7
    return t == last[0] + 1 and described == last[1] + 1 and words == [bcid << 28] and group is None


def write_run(handle, run):
    """Lines of empty data words as one span, or as a line if alone."""
    if len(run) > 1:
        handle.write(f"span {run[0][0]} {run[-1][0]} {run[0][1]} {run[0][2][0]:08x}\n")
    elif run:
        write_line(handle, *run[0])


def compress(value):
    """4E3M code of a sum: exact below 8, then the leading one's position and three truncated bits."""
    value = max(0, min(SUM_MAX, value))
    if value < 8:
        return value
    position = value.bit_length() - 1
    return ((position - 2) << 3) | ((value >> (position - 3)) & 7)


def decompress(code):
    exponent, mantissa = code >> 3, code & 7
    return mantissa if exponent == 0 else (8 + mantissa) << (exponent - 1)


def link_word(error, bcid, codes):
    word = (int(bool(error)) << 31) | ((bcid & 7) << 28)
    for cell, code in enumerate(codes):
        word |= code << (7 * cell)
    return word


def error_word(bcid):
    return ERROR_BIT | ((bcid & 7) << 28)


def clamp_latency(ctrl):
    return min(LATENCY_MAX, max(LATENCY_MIN, (ctrl >> 8) & 0x3F))


class Pulse:
    __slots__ = ("channel", "line", "rise_low", "rise_high", "high", "tot", "tags")

    def __init__(self, channel, line, rise_low, high):
        self.channel = channel
        self.line = line
        self.rise_low = rise_low
        self.rise_high = rise_low + CORE_NS
        self.high = high
        self.tot = min(high, TOT_MAX)
        self.tags = leading_edge_tags(self.rise_low, self.rise_high)

    def closure_ns(self):
        return self.rise_low + CORE_NS / 2 + self.tot * CORE_NS

    def fall_high(self):
        return self.rise_high + self.high * CORE_NS


def leading_edge_tags(low, high):
    """Bunches a leading edge arriving between low and high (ns) can be tagged with, the bunch of low first."""
    reach = TAG_WINDOW_NS + TAG_MARGIN_NS
    first = int(math.floor((low - reach) / BUNCH_NS))
    last = int(math.floor((high + reach) / BUNCH_NS))
    arrival = int(math.floor(low / BUNCH_NS))
    return [arrival] + [bunch for bunch in range(first, last + 1) if bunch != arrival]


def pulse_edges(bunch, offset, high, low=1, count=1):
    """Ranges (ns) of the leading and trailing edges of each pulse of a 'tot' line."""
    start = bunch * BUNCH_NS + offset + TOT_PHASE * CORE_NS
    edges = []
    for index in range(count):
        rise = start + index * (high + low) * CORE_NS
        edges.append(((rise, rise + CORE_NS), (rise + high * CORE_NS, rise + (high + 1) * CORE_NS)))
    return edges


def near_bunch_edge(low, high):
    """Whether an edge somewhere between low and high (ns) may lie within 1 ns of a bunch edge."""
    return math.floor((low - EDGE_MARGIN_NS) / BUNCH_NS) != math.floor((high + EDGE_MARGIN_NS) / BUNCH_NS)


def edges_clear(bunch, offset, high, low=1, count=1):
    return not any(near_bunch_edge(*edge) for pulse in pulse_edges(bunch, offset, high, low, count) for edge in pulse)


def parse_tot(stim, bunch, args, line_number):
    """A 'tot' line: channel, offset in ns, core cycles high, and optionally cycles low and a pulse count."""
    channel = int(args[0])
    offset = float(args[1])
    high = int(args[2])
    low = int(args[3]) if len(args) > 3 else 1
    count = int(args[4]) if len(args) > 4 else 1
    if not 0 <= channel < CHANNELS:
        raise ValueError("channel out of range")
    if high < 1 or low < 1 or count < 1:
        raise ValueError("cycles high, cycles low and the pulse count must be at least 1")
    if not 0.0 <= offset < BUNCH_NS:
        raise ValueError("offset outside the bunch")
    edges = pulse_edges(bunch, offset, high, low, count)
    previous = stim.tp_last_fall.get(channel)
    if previous is not None and edges[0][0][0] < previous + CORE_NS / 2:
        raise ValueError(f"channel {channel} pulse starts before its previous pulse has fallen")
    stim.tp_last_fall[channel] = edges[-1][1][1]
    for (rise_low, rise_high), fall in edges:
        stim.tp_pulses.append(Pulse(channel, line_number, rise_low, high))

        # Bunch-domain samples, with a warning where an edge may fall within 1 ns of a bunch edge
        if near_bunch_edge(rise_low, rise_high) or near_bunch_edge(*fall):
            stim.warnings.append(f"line {line_number}: tot pulse edge within 1 ns of a bunch edge")
        middle = rise_low + CORE_NS / 2
        first = int(math.floor(middle / BUNCH_NS))
        last = int(math.floor((middle + high * CORE_NS) / BUNCH_NS))
        for covered in range(first, last + 1):
            stim.samples[covered] |= 1 << channel


class Settings:
    """Offsets, cell map, TP_EN bits and cell thresholds of indirect target 3."""

    def __init__(self):
        self.offset = [0] * CHANNELS
        self.cell = [channel // (CHANNELS // CELLS) for channel in range(CHANNELS)]
        self.enable = [1] * CHANNELS
        self.threshold = [0] * CELLS

    def copy(self):
        other = Settings()
        other.offset = list(self.offset)
        other.cell = list(self.cell)
        other.enable = list(self.enable)
        other.threshold = list(self.threshold)
        return other

    def read(self, index):
        if index < CHANNELS:
            return self.offset[index] | self.cell[index] << 8 | self.enable[index] << 10
        return self.threshold[index - THRESHOLD_BASE]

    def write(self, index, data):
        if index < CHANNELS:
            self.offset[index] = data & 0xFF
            self.cell[index] = (data >> 8) & 3
            self.enable[index] = (data >> 10) & 1
        else:
            self.threshold[index - THRESHOLD_BASE] = data & SUM_MAX


class Timeline:
    """Values that change at known times, with a window around each change in which either value may apply."""

    def __init__(self, initial):
        self.starts = [-math.inf]
        self.ends = [-math.inf]
        self.values = [initial]

    def change(self, start, end, value):
        if start < self.ends[-1]:
            start = self.ends[-1]
        self.starts.append(start)
        self.ends.append(max(start, end))
        self.values.append(value)

    def at(self, time):
        """(value, other) where other is the previous value if the time lies inside a change window, else None."""
        index = bisect.bisect_right(self.starts, time) - 1
        if index > 0 and time < self.ends[index]:
            return self.values[index], self.values[index - 1]
        return self.values[index], None


class Group:
    def __init__(self, number, kind, min_run=0, note=""):
        self.number = number
        self.kind = kind
        self.min_run = min_run
        self.note = note


class TpModel:
    def __init__(self, stim):
        self.stim = stim
        self.settings = Settings()
        self.setting_writes = []
        self.boundaries = []
        self.bcid = {}
        self.mask_changes = []
        self.mask_last = 0
        self.soft_resets = []
        self.lines = {}
        self.groups = []
        self.counters = []
        self.notes = []
        self.totals = collections.Counter()
        self.same_pairs = []

    # Hooks of the bunch model

    def boundary(self, bunch, ctrl):
        self.boundaries.append((bunch, ctrl))

    def bunch(self, bunch, bcid, mask):
        self.bcid[bunch] = bcid
        if mask != self.mask_last:
            self.mask_changes.append((bunch, mask))
            self.mask_last = mask

    def soft_reset(self, bunch, bits):
        self.soft_resets.append((bunch, bits))

    def indirect(self, bunch, index, write, data):
        """Answer of indirect target 3 to an index below SETTINGS_COUNT."""
        if write:
            self.settings.write(index, data)
            self.setting_writes.append((bunch, self.settings.copy()))
            return data
        return self.settings.read(index)

    # Timing of the I2C writes

    def stop_on_pins(self, applied, address):
        from gr_stim import i2c_write_stop

        for start, stop, first, nbytes, _value in self.stim.writes:
            if stop == applied and first <= address < first + nbytes:
                return start + i2c_write_stop(nbytes)
        raise TpError(f"bunch {applied}: no write of address {address:02x} ends here")

    # Link settings

    def link_settings(self):
        from gr_model import CMD_RESYNC, fcmd_decode

        changes = []
        ctrl = CTRL_RESET
        for bunch, value in self.boundaries:
            if value == ctrl:
                continue
            command, _status = fcmd_decode(self.stim.fcmd.get(bunch, 0))
            if command != CMD_RESYNC:
                raise TpError(f"bunch {bunch}: TP_CTRL changes at a boundary whose bunch is not exact (use a RESYNC)")
            changes.append((bunch + CTRL_DELAY, value))
            ctrl = value
        return changes

    # Closures

    def settings_timeline(self):
        line = Timeline(Settings())
        for bunch, snapshot in self.setting_writes:
            stop = self.stop_on_pins(bunch, 0x3A)
            line.change(stop * BUNCH_NS, (stop + SETTING_TAKEN) * BUNCH_NS, snapshot)
        return line

    def mask_timeline(self):
        line = Timeline(0)
        resets = {bunch for bunch, _bits in self.soft_resets}
        written = {stop for _start, stop, *_rest in self.stim.writes}
        for bunch, mask in self.mask_changes:
            low, high = bunch + MASK_EITHER[0], bunch + MASK_EITHER[1]

            # A write or a soft reset acts somewhere between its STOP on the pins and the end of the handshake
            if bunch in written:
                low = bunch - WRITE_TAIL
            if bunch in resets:
                high += HANDSHAKE
            line.change(low * BUNCH_NS, high * BUNCH_NS, mask)
        return line

    def closures(self, settings_line, mask_line):
        """Kept closures per cell: (time in cycles, channel, energy, tags, certain mask, line), sorted by time."""
        cells = collections.defaultdict(list)
        for pulse in self.stim.tp_pulses:
            time = pulse.closure_ns()
            settings, other = settings_line.at(time)
            if other is not None:
                raise TpError(f"line {pulse.line}: closure of channel {pulse.channel} while a setting is written")
            channel = pulse.channel
            energy = max(pulse.tot - settings.offset[channel], 0)
            if energy == 0 or not settings.enable[channel]:
                self.totals["dropped"] += 1
                continue
            mask, previous = mask_line.at(time)
            masked = (mask >> channel) & 1
            certain = True
            if previous is not None and (previous >> channel) & 1 != masked:
                certain = False
                self.totals["mask_either"] += 1
            elif masked:
                self.totals["masked"] += 1
                continue
            cells[settings.cell[channel]].append((time / CORE_NS, channel, energy, pulse.tags, certain, pulse.line))
        for entries in cells.values():
            entries.sort()
        return cells

    # Holding queues and round robin

    def losses(self, cell, entries, settings_line):
        """Split a cell's closures into clusters and bound the closures each cluster loses."""
        result = []
        cluster = []
        for entry in entries:
            if cluster and entry[0] > cluster[0][0] + len(cluster) + SERVICE_SLACK:
                result.append(self.cluster_losses(cell, cluster, settings_line))
                cluster = []
            cluster.append(entry)
        if cluster:
            result.append(self.cluster_losses(cell, cluster, settings_line))
        return result

    def cluster_losses(self, cell, cluster, settings_line):
        """(lowest, highest, closures that may be lost) of one cluster."""
        by_channel = collections.defaultdict(list)
        for entry in cluster:
            by_channel[entry[1]].append(entry)
        if len(by_channel) == 1:
            return 0, 0, [], cluster
        settings, _other = settings_line.at(cluster[0][0] * CORE_NS)
        members = sum(1 for channel in range(CHANNELS) if settings.cell[channel] == cell)
        wait = members + SERVICE_SLACK
        maybe = []
        for closures in by_channel.values():
            for index in range(QUEUE_DEPTH, len(closures)):
                if closures[index][0] - closures[index - QUEUE_DEPTH][0] <= wait:
                    maybe.append(closures[index])
        if not maybe:
            return 0, 0, [], cluster
        excess = sum(max(0, len(closures) - QUEUE_DEPTH) for closures in by_channel.values())
        services = int(math.floor(cluster[-1][0] - cluster[0][0])) + 1
        lowest = max(0, excess - services)
        return lowest, len(maybe), maybe, cluster

    # Sums of each bunch

    def bunch_options(self, cells, settings_line):
        """Alternatives (error, four sums) and group key of every bunch with a closure, and the loss bounds."""
        base = collections.defaultdict(lambda: [0] * CELLS)
        uncertain = {}
        same_pairs = self.same_pairs
        lost_bounds = []

        def mark(bunch, item, line):
            if bunch in uncertain:
                raise TpError(f"line {line}: bunch {bunch} has two uncertain closures")
            uncertain[bunch] = item

        for cell, entries in cells.items():
            for lowest, highest, maybe, cluster in self.losses(cell, entries, settings_line):
                maybe_set = {id(entry) for entry in maybe}
                if highest:
                    tags = {tuple(entry[3]) for entry in maybe}
                    energies = {entry[2] for entry in maybe}
                    if len(tags) != 1 or len(next(iter(tags))) != 1 or len(energies) != 1:
                        raise TpError(f"cell {cell}: closures that may be lost differ in bunch or energy")
                    if any(not entry[4] for entry in cluster):
                        raise TpError(f"cell {cell}: a closure of uncertain mask in a cluster that may lose")
                    bunch = maybe[0][3][0]
                    mark(bunch, ("loss", cell, maybe[0][2], lowest, highest), maybe[0][5])
                    lost_bounds.append((maybe[0][0] * CORE_NS, lowest, highest))
                    self.totals["lost_low"] += lowest
                    self.totals["lost_high"] += highest
                for entry in cluster:
                    time, channel, energy, tags, certain, line = entry
                    if id(entry) in maybe_set:
                        base[tags[0]][cell] += energy
                        continue
                    if len(tags) > 2:
                        raise TpError(f"line {line}: leading edge may be tagged with three bunches")
                    if len(tags) == 2:
                        if not certain:
                            raise TpError(f"line {line}: ambiguous leading edge with an uncertain mask")
                        mark(tags[0], ("tag", cell, energy, len(same_pairs), True), line)
                        mark(tags[1], ("tag", cell, energy, len(same_pairs), False), line)
                        same_pairs.append(tags)
                        self.totals["tag_before_edge" if tags[1] > tags[0] else "tag_after_edge"] += 1
                    elif not certain:
                        mark(tags[0], ("mask", cell, energy), line)
                    else:
                        base[tags[0]][cell] += energy
        options = {}
        for bunch in set(base) | set(uncertain):
            sums = base[bunch]
            item = uncertain.get(bunch)
            if item is None:
                options[bunch] = ([(False, sums)], None)
            elif item[0] == "mask":
                other = list(sums)
                other[item[1]] += item[2]
                options[bunch] = ([(False, sums), (False, other)], None)
            elif item[0] == "tag":
                _kind, cell, energy, pair, first = item
                other = list(sums)
                other[cell] += energy
                choices = [(False, other), (False, sums)] if first else [(False, sums), (False, other)]
                options[bunch] = (choices, ("same", pair))
            else:
                _kind, cell, energy, lowest, highest = item
                choices = []
                for lost in range(lowest, highest + 1):
                    other = list(sums)
                    other[cell] -= lost * energy
                    choices.append((lost > 0, other))
                options[bunch] = (choices, None)
        return options, lost_bounds

    def words_of(self, bunch, options, settings_line):
        """Distinct link words that may describe a bunch, and its group key."""
        bcid = self.bcid.get(bunch)
        if bcid is None:
            raise TpError(f"bunch {bunch} is described before its BCID is known")
        choices, key = options.get(bunch, ([(False, [0] * CELLS)], None))
        settings, other = settings_line.at((bunch + FINAL_AGE) * BUNCH_NS)
        words = []
        for error, sums in choices:
            codes = []
            for cell in range(CELLS):
                value = min(SUM_MAX, sums[cell])
                if other is not None and value and (value < settings.threshold[cell]) != (
                        value < other.threshold[cell]):
                    raise TpError(f"bunch {bunch}: finalized while a threshold is written")
                codes.append(0 if value < settings.threshold[cell] else compress(value))
            words.append(link_word(error, bcid, codes))
        if len(set(words)) == 1:
            return words[:1], None
        if key is None:
            words = list(dict.fromkeys(words))
        return words, key

    # Link

    def finish(self, model, first_bunch, last_bunch):
        settings_line = self.settings_timeline()
        cells = self.closures(settings_line, self.mask_timeline())
        options, lost_bounds = self.bunch_options(cells, settings_line)
        changes = self.link_settings()

        # Windows of the soft resets
        bunch_resets = []
        core_resets = []
        for bunch, bits in self.soft_resets:
            stop = self.stop_on_pins(bunch, 0x03)
            end = stop + STOP_DETECT + HANDSHAKE
            if bits & 1:
                bunch_resets.append((stop, end))
            if bits & 2:
                core_resets.append((stop - FINAL_AGE - 1, end))

        group_of_pair = {}
        window_groups = {}
        ctrl = CTRL_RESET
        enabled = False
        latency = clamp_latency(ctrl)
        start = None
        last = -math.inf
        change_index = 0
        for t in range(first_bunch, last_bunch + 1):
            while change_index < len(changes) and changes[change_index][0] <= t:
                value = changes[change_index][1]
                change_index += 1
                if value & 1 and not enabled:
                    start = t
                    last = -math.inf
                enabled = bool(value & 1)
                latency = clamp_latency(value)
                self.notes.append(f"bunch {t}: link {'enabled' if enabled else 'disabled'}, latency {latency}")
            if not enabled or t < start + latency + START_IDLE:
                continue
            described = t - latency
            if described <= last:
                self.lines[t] = (described, [error_word(self.bcid[described])], None)
                self.totals["repeat_errors"] += 1
                continue
            last = described
            words, key = self.words_of(described, options, settings_line)
            group = None
            if key is not None:
                if key not in group_of_pair:
                    arrival, other = self.same_pairs[key[1]]
                    group_of_pair[key] = self.new_group("same", 0, f"leading edge of bunch {arrival} or {other}")
                group = group_of_pair[key]
            for index, (low, high) in enumerate(core_resets):
                if low <= described <= high:
                    if len(words) != 1 or group is not None:
                        raise TpError(f"bunch {described}: uncertain sums inside a core soft-reset window")
                    if ("core", index) not in window_groups:
                        window_groups[("core", index)] = self.new_group("window", FINAL_AGE - 1,
                                                                        f"core soft reset, bunches {low} to {high}")
                    group = window_groups[("core", index)]
                    words = [words[0], error_word(self.bcid[described])]
            for index, (low, high) in enumerate(bunch_resets):
                if low <= t <= high + 1 + latency + START_IDLE - 1:
                    if len(words) != 1 or group is not None:
                        raise TpError(f"bunch {described}: uncertain word inside a bunch soft-reset window")
                    if ("bunch", index) not in window_groups:
                        window_groups[("bunch", index)] = self.new_group(
                            "window", latency + START_IDLE + 1, f"bunch soft reset, link bunches from {low}")
                    group = window_groups[("bunch", index)]
                    words = [words[0], IDLE_WORD]
            self.lines[t] = (described, words, group)
            self.totals["words"] += 1

        # Counters at each read that covers them
        missing_groups = [number for key, number in window_groups.items() if key[0] == "core"]
        for start_bunch, stop, address, nbytes in self.stim.reads:
            for counter in (ADDRESS_LOST, ADDRESS_MISSING):
                inside = [address <= counter + offset < address + nbytes for offset in (0, 1)]
                if not any(inside):
                    continue
                if not all(inside):
                    raise TpError(f"bunch {start_bunch}: read covers one byte of counter {counter:02x}")
                if counter == ADDRESS_LOST:
                    done = [bound for bound in lost_bounds if bound[0] < (start_bunch - 20) * BUNCH_NS]
                    low = min(0xFFFF, sum(bound[1] for bound in done))
                    high = min(0xFFFF, sum(bound[2] for bound in done))
                    self.counters.append((start_bunch, counter, low, high, []))
                else:
                    self.counters.append((start_bunch, counter, 0, 0, missing_groups))
        self.patch_reads(model)

    def new_group(self, kind, min_run, note):
        group = Group(len(self.groups), kind, min_run, note)
        self.groups.append(group)
        return group.number

    def patch_reads(self, model):
        """Leave the counter bytes of the reads to the link receiver, which checks them against tp.txt."""
        patched = []
        for start, address, nbytes, value, mask in model.read_results:
            for counter in (ADDRESS_LOST, ADDRESS_MISSING):
                for offset in (0, 1):
                    index = counter + offset - address
                    if 0 <= index < nbytes:
                        mask &= ~(0xFF << (8 * index))
                        value &= ~(0xFF << (8 * index))
            patched.append((start, address, nbytes, value, mask))
        model.read_results = patched

    def write(self, directory):
        with open(os.path.join(directory, "tp.txt"), "w") as handle:
            handle.write("# link_bunch described_bunch count words... group or - (every other bunch sends the idle word)\n")
            handle.write("# span first_link_bunch last_link_bunch first_described_bunch first_word (no sums)\n")
            for group in self.groups:
                handle.write(f"group {group.number} {group.kind} {group.min_run}\n")
            for start, counter, low, high, groups in self.counters:
                listed = " ".join(str(number) for number in groups) or "-"
                handle.write(f"counter {start} {counter:02x} {low} {high} {listed}\n")
            run = []
            for t in sorted(self.lines):
                described, words, group = self.lines[t]
                if run and not follows(run[-1], t, described, words, group):
                    write_run(handle, run)
                    run = []
                if group is None and len(words) == 1 and words[0] & ~BCID_FIELD == 0:
                    run.append((t, described, words, group))
                    continue
                write_line(handle, t, described, words, group)
            write_run(handle, run)

    def summary(self):
        lines = [f"tp {key} {value}" for key, value in sorted(self.totals.items())]
        lines += [f"tp group {group.number} {group.kind} {group.min_run} {group.note}" for group in self.groups]
        lines += [f"tp note {note}" for note in self.notes]
        return lines
