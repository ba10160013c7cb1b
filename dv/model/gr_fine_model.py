# Gustavia-ROC fine time stamp model

import bisect
import collections
import os

BUNCH_PS = 25000
CORE_PS = 2604
TAPS = 32
COUNT_MOD = 512
GUARD = 32
STAMP_MIN = -GUARD
STAMP_MAX = 339
NO_STAMP = 0x800
STAMP_MASK = 0xFFF
CHANNELS = 64

# Valid filtered patterns hold this many ones
PATTERN_ONES = (12, 20)

# Analog timing of the interpolator in ps
READY_AFTER_LATCH = (200, 1000)
LATCH_AFTER_CLEAR = 300

# Bounds of the interpolator skews in units
DLL_SKEW_UNITS = 8
REFERENCE_SKEW_UNITS = 24

# A DLL tap lies less than one unit from its place among equal taps
TAP_SPREAD_UNITS = 1

# Read age that the design asserts, in core cycles
AGE_MAX = 480

# A hit with at most this many other edges around it is read within LIGHT_READ core cycles
LIGHT_EDGES = 4
LIGHT_BEFORE = 40
LIGHT_AFTER = 16
LIGHT_READ = 24

# Core cycles around a lock change or a reset exit in which an edge may or may not be stamped
LOCK_DRIFT = 8
PASS_CYCLES = 80

# Core cycles after the reset exit within which the first references may be discarded
REFERENCE_PAIR_CYCLES = 24

COUNTER_ADDRESS = {"CNT_FINE_BAD_TAPS": 0x72, "CNT_FINE_NO_STAMP": 0x74, "CNT_FINE_NO_BUNCH": 0x76,
                   "CNT_FINE_LOCK_LOSS": 0x78}
COUNTER_NAMES = list(COUNTER_ADDRESS)
COUNTER_LIMIT = 0xFFFF

# Latch outcomes of an edge
LATCHED = "latched"
MAYBE = "maybe"
IGNORED = "ignored"
DISCARDED = "discarded"


class FineError(Exception):
    pass


# Gray code and tap pattern


def gray(value):
    return value ^ (value >> 1)


def gray_to_binary(code):
    value = 0
    while code:
        value ^= code
        code >>= 1
    return value


def clean_taps(phase):
    """Taps of a register latched at this phase: taps phase - 15 to phase are 1."""
    taps = 0
    for tap in range(TAPS):
        if (phase - tap) % TAPS < TAPS // 2:
            taps |= 1 << tap
    return taps


def rotated_flips(phase, flips):
    """Flips given relative to a phase, bit j for tap phase + j, as a mask of taps."""
    mask = 0
    for offset in range(TAPS):
        if (flips >> offset) & 1:
            mask |= 1 << ((phase + offset) % TAPS)
    return mask


def flipped_taps(phase, flips):
    """Clean taps with the taps phase + j flipped for every bit j of flips."""
    return clean_taps(phase) ^ rotated_flips(phase, flips)


def dll_taps(since_ps, core_ps, offsets):
    """Taps of a DLL whose tap k lies offsets[k] ps from k/32 of a period, latched since_ps after tap 0 rose.

    Tap k is 1 while less than half a period has passed since it rose. The sums are scaled by 32 to stay whole.
    """
    taps = 0
    for tap in range(TAPS):
        since_tap = (TAPS * since_ps - tap * core_ps - TAPS * offsets[tap]) % (TAPS * core_ps)
        if since_tap < TAPS * core_ps // 2:
            taps |= 1 << tap
    return taps


def decode_taps(taps):
    """Phase of a tap pattern by the majority filter, or None when it has no valid transition."""
    bits = [(taps >> tap) & 1 for tap in range(TAPS)]
    filtered = [int(bits[tap - 1] + bits[tap] + bits[(tap + 1) % TAPS] >= 2) for tap in range(TAPS)]
    falls = [tap for tap in range(TAPS) if filtered[tap] and not filtered[(tap + 1) % TAPS]]
    if len(falls) != 1 or not PATTERN_ONES[0] <= sum(filtered) <= PATTERN_ONES[1]:
        return None
    return falls[0]


def choose_count(phase, rise_gray, fall_gray):
    """Binary count of the cycle a phase belongs to, from the copy that was not changing."""
    if 8 <= phase <= 23:
        return gray_to_binary(rise_gray)
    if phase >= 24:
        return gray_to_binary(fall_gray)
    return (gray_to_binary(fall_gray) + 1) % COUNT_MOD


def extend_count(count, now):
    """Cycle number at or before now whose low nine bits are count."""
    return now - ((now - count) % COUNT_MOD)


def register_time(taps, rise_gray, fall_gray, now):
    """Time T = 32 N + p of a register read, or None for a pattern with no valid transition."""
    phase = decode_taps(taps)
    if phase is None:
        return None
    return TAPS * extend_count(choose_count(phase, rise_gray, fall_gray), now) + phase


def signed_stamp(field):
    """Stamp value of a 12-bit time field."""
    return field - (1 << 12) if field & 0x800 else field


# Clocks


class Clocks:
    """Bunch clock, core clock and DLL, with times in ps from the edge that starts bunch 0."""

    def __init__(self, bunch_ps=BUNCH_PS, core_ps=CORE_PS, core_phase_ps=0, dll_phase_ps=0, skew_ps=0, skews=(),
                 tap_offsets=None):
        self.bunch_ps = bunch_ps
        self.core_ps = core_ps
        self.core_phase_ps = core_phase_ps
        self.dll_phase_ps = dll_phase_ps
        self.skew_ps = skew_ps
        self.skew_changes = sorted(skews)
        self.skew_bunches = [bunch for bunch, _skew in self.skew_changes]
        self.tap_offsets = tuple(tap_offsets) if tap_offsets is not None else (0,) * TAPS

    def check(self):
        if self.bunch_ps != BUNCH_PS:
            raise FineError(f"bunch period {self.bunch_ps} ps, the continuous build runs at {BUNCH_PS} ps")
        if self.core_ps % 2 or not 2000 <= self.core_ps <= 3000:
            raise FineError(f"core period {self.core_ps} ps is not an even number near {CORE_PS}")
        if not 0 <= self.core_phase_ps < self.core_ps:
            raise FineError(f"core phase {self.core_phase_ps} ps outside one period")
        if abs(self.dll_phase_ps) * TAPS >= DLL_SKEW_UNITS * self.core_ps:
            raise FineError(f"DLL skew {self.dll_phase_ps} ps is not within {DLL_SKEW_UNITS} units")
        for skew in [self.skew_ps] + [value for _bunch, value in self.skew_changes]:
            if abs(skew) * TAPS >= REFERENCE_SKEW_UNITS * self.core_ps:
                raise FineError(f"reference skew {skew} ps is not within {REFERENCE_SKEW_UNITS} units")
        offsets = self.tap_offsets
        if len(offsets) != TAPS or offsets[0] != 0:
            raise FineError(f"{len(offsets)} tap offsets, expected {TAPS} with tap 0 at the DLL skew")
        for tap, offset in enumerate(offsets):
            if abs(offset) * TAPS >= TAP_SPREAD_UNITS * self.core_ps:
                raise FineError(f"tap {tap} lies {offset} ps from its place, not within {TAP_SPREAD_UNITS} unit")
            if tap and TAPS * (offset - offsets[tap - 1]) <= -self.core_ps:
                raise FineError(f"tap {tap} rises no later than tap {tap - 1}")

    def unequal(self):
        return any(self.tap_offsets)

    def rise_index(self, time):
        """Number of the last rising core edge at or before the time."""
        return (time - self.core_phase_ps) // self.core_ps

    def fall_index(self, time):
        """Number of the cycle whose falling edge is the last one at or before the time."""
        return (time - self.core_phase_ps - self.core_ps // 2) // self.core_ps

    def rise_after(self, time):
        """First rising core edge strictly after the time."""
        return self.core_phase_ps + (self.rise_index(time) + 1) * self.core_ps

    def phase(self, time):
        """Phase of a latch as the DLL sees it, 0 to 31."""
        return (TAPS * (time - self.core_phase_ps - self.dll_phase_ps) // self.core_ps) % TAPS

    def units(self, time):
        """Exact time in units on the scale of the counts."""
        return TAPS * (time - self.core_phase_ps - self.dll_phase_ps) // self.core_ps

    def latch(self, time, flips=0):
        """Taps and both Gray counts that a register latched at this time holds."""
        since = (time - self.core_phase_ps - self.dll_phase_ps) % self.core_ps
        taps = dll_taps(since, self.core_ps, self.tap_offsets) ^ rotated_flips(self.phase(time), flips)
        rise = gray(self.rise_index(time) % COUNT_MOD)
        fall = gray(self.fall_index(time) % COUNT_MOD)
        return taps, rise, fall

    def read_time(self, time, flips=0):
        """Time the block decodes from a register latched at this time and read a few cycles later."""
        taps, rise, fall = self.latch(time, flips)
        return register_time(taps, rise, fall, self.rise_index(time) + 8)

    def skew(self, bunch):
        """Skew of the reference register in force for the edge that starts a bunch."""
        index = bisect.bisect_right(self.skew_bunches, bunch) - 1
        return self.skew_changes[index][1] if index >= 0 else self.skew_ps

    def reference(self, bunch):
        return bunch * self.bunch_ps + self.skew(bunch)

    def cycles(self, count):
        return count * self.core_ps


# Edges


class Edge:
    __slots__ = ("time", "channel", "flips", "line", "outcome", "value", "bunches", "writes")

    def __init__(self, time, channel, flips, line):
        self.time = time
        self.channel = channel
        self.flips = flips
        self.line = line
        self.outcome = LATCHED
        self.value = None
        self.bunches = []
        self.writes = {}


class Window:
    """Edges latched inside [start, end) are discarded, and those within the margins may be."""

    __slots__ = ("start", "end", "before", "after", "kind")

    def __init__(self, start, end, before, after, kind):
        self.start = start
        self.end = end
        self.before = before
        self.after = after
        self.kind = kind

    def outcome(self, time):
        if self.start <= time < self.end:
            return DISCARDED
        if self.start - self.before <= time < self.end + self.after:
            return MAYBE
        return None


class FineModel:
    """Stamps of every channel and bunch from the edge times, and the counters of gr_fine."""

    def __init__(self, stim):
        self.stim = stim
        self.clocks = None
        if stim.fine_taps is not None and not stim.fine_clocks:
            raise FineError("a taps line needs the clocks line")
        if stim.fine_clocks:
            self.clocks = Clocks(*stim.fine_clocks, skews=stim.fine_skews, tap_offsets=stim.fine_taps)
        self.notes = []
        self.edges = [[] for _ in range(CHANNELS)]
        self.references = {}
        self.reference_times = []
        self.windows = []
        self.message_gaps = []
        self.core_resets = []
        self.lock_losses = 0
        self.bad_taps = [0, 0]
        self.no_bunch = [0, 0]
        self.totals = collections.Counter()
        if self.clocks is None:
            return
        self.clocks.check()
        self.last_bunch = stim.end + stim.drain + 2
        self.collect_edges()
        self.collect_windows()
        self.collect_references()
        for channel in range(CHANNELS):
            self.latch_channel(channel)
        self.gap_hits = [collections.Counter() for _gap in self.message_gaps]
        for channel in range(CHANNELS):
            for edge in self.edges[channel]:
                self.place(edge)

        # The messages stop for at least one bunch of each gap, so its hits in the middle of a bunch count
        for (_low, _high, first, last), hits in zip(self.message_gaps, self.gap_hits):
            self.no_bunch[0] += min(hits[bunch] for bunch in range(first, last + 1))

    def active(self):
        return self.clocks is not None

    # Edges of the stimulus

    def collect_edges(self):
        clocks = self.clocks
        for _bunch, _channel, offset, *_rest, line in self.stim.fine_pulses + self.stim.fine_tots:
            if not isinstance(offset, int):
                raise FineError(f"line {line}: an offset of an interpolator case must be a whole number of ps")
        for bunch, channel, offset, flips, line in self.stim.fine_pulses:
            self.edges[channel].append(Edge(bunch * BUNCH_PS + offset, channel, flips, line))
        for bunch, channel, offset, high, low, count, flips, line in self.stim.fine_tots:
            first = clocks.rise_after(bunch * BUNCH_PS + offset) + clocks.core_ps // 2
            for index in range(count):
                start = first + index * (high + low) * clocks.core_ps
                self.edges[channel].append(Edge(start, channel, flips if index == 0 else 0, line))
        for channel in range(CHANNELS):
            self.edges[channel].sort(key=lambda edge: edge.time)
        self.all_times = sorted(edge.time for edges in self.edges for edge in edges)

    def collect_windows(self):
        from gr_model import HANDSHAKE_BUNCHES, REG, STOP_DETECT_BUNCHES, i2c_write_stop

        clocks = self.clocks
        drift = clocks.cycles(LOCK_DRIFT)
        level = 1
        fall = None
        for bunch, offset, value in self.stim.fine_lock:
            time = bunch * BUNCH_PS + offset
            if value == level:
                continue
            level = value
            if not value:
                fall = time
                continue
            if time - fall < 2 * clocks.core_ps:
                raise FineError(f"bunch {bunch}: lock low for less than two core periods")
            self.lock_losses += 1
            self.windows.append(Window(fall + drift, time - drift, clocks.cycles(AGE_MAX) + drift,
                                       clocks.cycles(PASS_CYCLES) + drift, "lock"))
            self.notes.append(f"lock low from {fall} ps to {time} ps")
        if not level:
            raise FineError("the stimulus leaves the lock low at its end")

        address = REG["SOFT_RESET"][0]
        for start, stop, first, nbytes, value in self.stim.writes:
            if not first <= address < first + nbytes:
                continue
            bits = (value >> (8 * (address - first))) & 3
            pins = start + i2c_write_stop(nbytes)
            end = max(stop, pins + STOP_DETECT_BUNCHES) + HANDSHAKE_BUNCHES
            # The block may read normally up to any bunch of the handshake, so no read is certainly lost
            if bits & 2:
                self.core_resets.append((pins, end))
                after = (end - pins) * BUNCH_PS + clocks.cycles(PASS_CYCLES + REFERENCE_PAIR_CYCLES)
                self.windows.append(Window(pins * BUNCH_PS, pins * BUNCH_PS, clocks.cycles(AGE_MAX), after, "core"))
            if bits & 1:
                self.message_gaps.append((pins - 2, end + 1, pins, end))

        # The core leaves i_rst_n a few bunches into the stimulus
        self.windows.append(Window(-BUNCH_PS, 4 * BUNCH_PS, 0, clocks.cycles(PASS_CYCLES), "reset"))

    def window_outcome(self, time):
        outcomes = [window.outcome(time) for window in self.windows]
        if DISCARDED in outcomes:
            return DISCARDED
        if MAYBE in outcomes:
            return MAYBE
        return None

    def collect_references(self):
        clocks = self.clocks
        flips = self.stim.fine_reference_flips
        for bunch in range(0, self.last_bunch + 2):
            time = clocks.reference(bunch)
            value = clocks.read_time(time, flips.get(bunch, 0))
            outcome = self.window_outcome(time) or LATCHED
            if value is None and outcome == LATCHED:
                self.bad_taps[0] += 1
                self.bad_taps[1] += 1
            elif value is None and outcome == MAYBE:
                self.bad_taps[1] += 1
            if value is None:
                outcome = DISCARDED
            self.references[bunch] = (value, outcome)
            exact = clocks.units(time)
            self.reference_times.append(exact if value is None else value)

    # Latching

    def light(self, time):
        clocks = self.clocks
        low = bisect.bisect_left(self.all_times, time - clocks.cycles(LIGHT_BEFORE))
        high = bisect.bisect_right(self.all_times, time + clocks.cycles(LIGHT_AFTER))
        return high - low - 1 <= LIGHT_EDGES

    def clear_bounds(self, time):
        """Earliest and latest start of the clear cycle of a register latched at this time."""
        clocks = self.clocks
        earliest = time + READY_AFTER_LATCH[0] + clocks.core_ps
        quiet = self.light(time) and self.window_outcome(time) is None
        cycles = LIGHT_READ if quiet else AGE_MAX
        return earliest, time + READY_AFTER_LATCH[1] + clocks.cycles(cycles)

    def latch_channel(self, channel):
        """Latch outcome of each edge: a full register ignores an edge until its clear cycle has ended."""
        clocks = self.clocks
        latch_after = clocks.core_ps + LATCH_AFTER_CLEAR
        full_until = None
        open_until = None
        open_edge = None
        for edge in self.edges[channel]:
            if full_until is not None and edge.time < full_until:
                edge.outcome = IGNORED
                self.totals["edges ignored while full"] += 1
                continue
            if open_until is not None and edge.time < open_until:
                if open_edge is not None:
                    raise FineError(f"lines {open_edge.line} and {edge.line}: channel {channel} has two edges "
                                    "that may or may not latch one after the other")
                edge.outcome = MAYBE
                self.totals["edges that may meet a full register"] += 1
            else:
                edge.outcome = LATCHED
            earliest, latest = self.clear_bounds(edge.time)
            if edge.outcome == LATCHED:
                full_until = earliest + latch_after
                open_until = latest + latch_after
                open_edge = None
            else:
                full_until = None
                open_until = max(open_until, latest + latch_after)
                open_edge = edge

            # The register holds the edge either way; a window decides only whether its read is kept
            window = self.window_outcome(edge.time)
            if window == DISCARDED:
                edge.outcome = DISCARDED
            elif window == MAYBE:
                edge.outcome = MAYBE

    # Placement

    def known(self, bunch):
        """Whether a bunch's reference and message are there: "yes", "no" or "maybe"."""
        value, outcome = self.references.get(bunch, (None, DISCARDED))
        if outcome == DISCARDED:
            return "no"
        answer = "maybe" if outcome == MAYBE else "yes"
        for low, high, _first, _last in self.message_gaps:
            if low <= bunch <= high:
                answer = "maybe"
        return answer

    def candidates(self, value):
        """Bunches that the placement rule gives a hit of time T, from the reference times."""
        times = self.reference_times
        bunch = bisect.bisect_right(times, value) - 1
        if bunch < 0:
            return []
        chosen = [bunch]
        if bunch + 1 < len(times) and value >= times[bunch + 1] - GUARD:
            chosen.append(bunch + 1)
        if value < times[bunch] + GUARD and bunch > 0:
            chosen.insert(0, bunch - 1)
        return chosen

    def place(self, edge):
        """Stamps an edge writes, each certain or not, and its share of the counters."""
        if edge.outcome in (IGNORED, DISCARDED):
            return
        clocks = self.clocks
        read = edge.outcome == LATCHED
        edge.value = clocks.read_time(edge.time, edge.flips)
        if edge.value is None:
            self.bad_taps[0] += read
            self.bad_taps[1] += 1
            self.totals["hits with a bad tap pattern"] += 1
            return

        # A bubble and the tap spread can each move the decoded time by one unit
        spread = max(1, bool(edge.flips) + clocks.unequal())
        if abs(edge.value - clocks.units(edge.time)) > spread:
            raise FineError(f"line {edge.line}: decoded time {edge.value} more than {spread} units from "
                            f"{clocks.units(edge.time)}")
        edge.bunches = self.candidates(edge.value)
        if not edge.bunches:
            raise FineError(f"line {edge.line}: edge before the first reference")

        # Any reference around the candidates that may be missing leaves the choice of bunches open
        around = range(edge.bunches[0] - 1, edge.bunches[-1] + 2)
        references = all(self.references.get(bunch, (None, DISCARDED))[1] == LATCHED for bunch in around)
        states = []
        for bunch in edge.bunches:
            reference = self.references[bunch][0]
            state = self.known(bunch)
            states.append(state)
            if state == "no" or reference is None:
                continue
            stamp = edge.value - reference

            # Two reference times decoded apart by the tap spread and bubbles can put a guard stamp just past 339
            if not STAMP_MIN <= stamp <= STAMP_MAX:
                states[-1] = "no"
                self.totals["guard stamps out of range"] += 1
                continue
            edge.writes[bunch] = (stamp, read and references and state == "yes")

        # No bunch known: counted for certain only when the edge is read and every candidate is unknown
        if read and references and len(edge.bunches) == 1:
            for index, (_low, _high, first, last) in enumerate(self.message_gaps):
                if first <= edge.bunches[0] <= last:
                    self.gap_hits[index][edge.bunches[0]] += 1
        if all(state == "no" for state in states):
            self.no_bunch[0] += read and not self.reachable(edge, ("yes", "maybe"))
            self.no_bunch[1] += 1
        elif not references or "yes" not in states:
            self.no_bunch[1] += 1

    def reachable(self, edge, states):
        """Whether a bunch next to an edge's candidates, known as one of states, takes it within the range.

        A hit whose own reference edge was lost may still fall within the range of a neighbour, and is then
        not counted as finding no bunch.
        """
        for bunch in range(edge.bunches[0] - 1, edge.bunches[-1] + 2):
            reference = self.references.get(bunch, (None, DISCARDED))[0]
            if reference is None or self.known(bunch) not in states:
                continue
            if STAMP_MIN <= edge.value - reference <= STAMP_MAX:
                return True
        return False

    def options(self, bunch, channel, after=None):
        """Accepted time fields of a hit channel of a column: the first stamp written, or 0x800.

        With after set, only the stamps of edges latched at or after that time count.
        """
        if not self.active():
            return [NO_STAMP]
        accepted = []
        for edge in self.edges[channel]:
            if bunch not in edge.writes or (after is not None and edge.time < after):
                continue
            stamp, certain = edge.writes[bunch]
            field = stamp & STAMP_MASK
            if field not in accepted:
                accepted.append(field)
            if certain:
                return accepted
        accepted.append(NO_STAMP)
        return accepted

    # Outputs

    def counter_bounds(self, no_stamp):
        low = {
            "CNT_FINE_BAD_TAPS": self.bad_taps[0],
            "CNT_FINE_NO_STAMP": no_stamp[0],
            "CNT_FINE_NO_BUNCH": self.no_bunch[0],
            "CNT_FINE_LOCK_LOSS": self.lock_losses,
        }
        high = {
            "CNT_FINE_BAD_TAPS": self.bad_taps[1],
            "CNT_FINE_NO_STAMP": no_stamp[1],
            "CNT_FINE_NO_BUNCH": self.no_bunch[1],
            "CNT_FINE_LOCK_LOSS": self.lock_losses,
        }
        return {name: (min(COUNTER_LIMIT, low[name]), min(COUNTER_LIMIT, high[name])) for name in COUNTER_NAMES}

    def summary(self):
        lines = []
        if not self.active():
            return lines
        clocks = self.clocks
        lines.append(f"fine clocks core {clocks.core_ps} ps phase {clocks.core_phase_ps} ps "
                     f"dll {clocks.dll_phase_ps} ps "
                     f"skew {clocks.skew_ps} ps")
        lines.append("fine taps " + " ".join(str(offset) for offset in clocks.tap_offsets) + " ps")
        outcomes = collections.Counter(edge.outcome for edges in self.edges for edge in edges)
        for name in (LATCHED, MAYBE, IGNORED, DISCARDED):
            lines.append(f"fine edges {name} {outcomes[name]}")
        for key, value in sorted(self.totals.items()):
            lines.append(f"fine {key} {value}")
        lines.append(f"fine bad_taps {self.bad_taps[0]} to {self.bad_taps[1]}")
        lines.append(f"fine no_bunch {self.no_bunch[0]} to {self.no_bunch[1]}")
        lines.append(f"fine lock_losses {self.lock_losses}")
        lines += [f"fine note {note}" for note in self.notes]
        return lines


def write_fine(directory, clocks, alternatives, headers, counters):
    """fine.txt: the clocks, the accepted time fields and header words, and the counter bounds at each read."""
    with open(os.path.join(directory, "fine.txt"), "w") as handle:
        handle.write("# time frame word count fields..., header frame count words..., counter start address low high\n")
        if clocks is not None:
            handle.write(f"clocks {clocks.bunch_ps} {clocks.core_ps} {clocks.core_phase_ps} {clocks.dll_phase_ps} "
                         f"{clocks.skew_ps}\n")
        for (frame, word), fields in sorted(alternatives.items()):
            listed = " ".join(f"{field:03x}" for field in fields)
            handle.write(f"time {frame} {word} {len(fields)} {listed}\n")
        for frame, words in sorted(headers.items()):
            listed = " ".join(f"{word:08x}" for word in words)
            handle.write(f"header {frame} {len(words)} {listed}\n")
        for start, address, low, high in counters:
            handle.write(f"counter {start} {address:02x} {low} {high}\n")
