# Readback signature and upset counter model

import collections
import zlib

SIG_REGISTERS = [
    ("CNT_SEU_REG", 0x7C, 2, 16, 0, "WC"),
    ("CNT_SEU_SHADOW", 0x7E, 2, 16, 0, "WC"),
    ("CNT_SHADOW_ERR", 0x80, 2, 16, 0, "WC"),
    ("CNT_REG_CRC_ERR", 0x82, 2, 16, 0, "WC"),
    ("CNT_TAB_CRC_ERR", 0x84, 2, 16, 0, "WC"),
    ("CRC_CTRL", 0x86, 1, 2, 0, "RW"),
    ("CRC_STATUS", 0x87, 1, 3, 0, "W1C"),
    ("REG_CRC", 0x88, 4, 32, 0, "RO"),
    ("REG_CRC_REF", 0x8C, 4, 32, 0, "RW"),
    ("REG_CRC_PASSES", 0x90, 1, 8, 0, "RO"),
    ("TAB_CRC_PASSES", 0x91, 1, 8, 0, "RO"),
    ("TAB_CRC", 0x94, 4, 32, 0, "RO"),
    ("TAB_CRC_REF", 0x98, 4, 32, 0, "RW"),
]
SIG_FIRST = 0x7C
SIG_LAST = 0x9B
SIG_NAMES = [row[0] for row in SIG_REGISTERS]
SIG_FIELD = {name: (address, nbytes, width) for name, address, nbytes, width, _reset, _access in SIG_REGISTERS}
SIG_AT = {address + offset: (name, offset) for name, address, nbytes, *_rest in SIG_REGISTERS
          for offset in range(nbytes)}
SIG_COUNTERS = ["CNT_SEU_REG", "CNT_SEU_SHADOW", "CNT_SHADOW_ERR", "CNT_REG_CRC_ERR", "CNT_TAB_CRC_ERR"]
PASS_COUNTS = ["REG_CRC_PASSES", "TAB_CRC_PASSES"]
COUNT_LIMIT = 0xFFFF

# CRC_CTRL and CRC_STATUS bits
REG_CHECK = 1
TAB_CHECK = 2
REG_CRC_ERR = 1
TAB_CRC_ERR = 2
SHADOW_ERR = 4

# Register image: address and the bits a read returns in the continuous and the train build
IMAGE = [
    (0x02, 0x07, 0x07),
    (0x04, 0xFF, 0xFF),
    (0x05, 0x03, 0x03),
    (0x06, 0x3F, 0x3F),
    (0x07, 0x07, 0x07),
    (0x08, 0xFF, 0xFF),
    (0x09, 0x0F, 0x0F),
    (0x0A, 0xFF, 0xFF),
    (0x0B, 0xFF, 0xFF),
    (0x0C, 0xFF, 0xFF),
    (0x0D, 0xFF, 0xFF),
    (0x0E, 0x1F, 0x1F),
    (0x0F, 0xFF, 0xFF),
    (0x10, 0xFF, 0xFF),
    (0x11, 0xFF, 0xFF),
    (0x12, 0xFF, 0xFF),
    (0x13, 0xFF, 0xFF),
    (0x14, 0xFF, 0xFF),
    (0x15, 0xFF, 0xFF),
    (0x16, 0xFF, 0xFF),
    (0x17, 0xFF, 0xFF),
    (0x20, 0x0F, 0x0F),
    (0x21, 0xFF, 0xFF),
    (0x22, 0xFF, 0xFF),
    (0x23, 0x0F, 0x0F),
    (0x24, 0xFF, 0xFF),
    (0x25, 0x01, 0x01),
    (0x26, 0xFF, 0xFF),
    (0x27, 0x01, 0x01),
    (0x28, 0xFF, 0xFF),
    (0x29, 0xFF, 0xFF),
    (0x2A, 0xFF, 0xFF),
    (0x2B, 0xFF, 0xFF),
    (0x2C, 0xFF, 0xFF),
    (0x2D, 0xFF, 0xFF),
    (0x2E, 0xFF, 0x00),
    (0x2F, 0x3F, 0x00),
    (0x3C, 0x01, 0x00),
    (0x3E, 0xF3, 0xF3),
    (0x3F, 0xFF, 0xFF),
]
IMAGE_ADDRESSES = [address for address, _cont, _train in IMAGE]
IMAGE_SET = set(IMAGE_ADDRESSES)

# Addresses of the registers marked shadow or config, and of CTRL
SHADOWED_ADDRESSES = {0x04, 0x05, 0x06, 0x07, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, *range(0x10, 0x18), *range(0x20, 0x30),
                      0x3C, 0x3E, 0x3F}
CTRL_ADDRESS = 0x02

# Table image
TABLE_CHANNELS = {"cont": 64, "train": 36}
TP_WORDS = 68
TABLE_BYTES = {"cont": 8 * 128 + 2 * TP_WORDS, "train": 8 * 72}

# Walker and crossing timing: bunch clocks of a register pass, core cycles of a table pass with the port idle
# (one byte per cycle at best, the specification's bound at worst), and the cycles a column's drain takes from
# the port
REG_PASS = 40
TABLE_PASS_CYCLES = {"cont": (1160, 1200), "train": (576, 620)}
CORE_PER_BUNCH = {"cont": 9.6, "train": 76.8}
DRAIN_CYCLES = 2
CROSSING_BUNCHES = (2, 4)

# Bunch clocks of a continuous table pass with the port idle, handover included, shortest and longest
TABLE_PASS_BUNCHES = (int(TABLE_PASS_CYCLES["cont"][0] / CORE_PER_BUNCH["cont"]) + CROSSING_BUNCHES[0],
                      int(TABLE_PASS_CYCLES["cont"][1] / CORE_PER_BUNCH["cont"]) + 1 + CROSSING_BUNCHES[1])


def sig_address(address):
    return SIG_FIRST <= address <= SIG_LAST


def saturate(value, amount=1, limit=COUNT_LIMIT):
    return min(limit, value + amount)


def signature(data):
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF


def register_image(regs, build="cont"):
    """The 40 bytes of the register image from the stored register bytes, as reads return them."""
    column = 1 if build == "cont" else 2
    return bytes(regs[row[0]] & row[column] for row in IMAGE)


def tp_words_of(settings):
    """The 68 values of indirect target 3 from a gr_tp_model Settings."""
    return [settings.read(index) for index in range(TP_WORDS)]


def table_image(entries, tp_words=None):
    data = bytearray()
    for entry in entries:
        data += (entry & (1 << 64) - 1).to_bytes(8, "little")
    for word in tp_words or []:
        data += (word & 0xFFFF).to_bytes(2, "little")
    return bytes(data)


class Compare:
    """One signature compare: matching or faulty, suspended by a change of its image."""

    def __init__(self):
        self.enabled = False
        self.suspended = False
        self.faulty = False
        self.previous = None
        self.status = False
        self.count = 0

    def result(self, value, reference):
        """Compare one pass; a value of None is a wrong pass that equals nothing. True when it declares a fault."""
        if not self.enabled or self.suspended:
            return False
        same = value is not None and value == self.previous
        self.previous = value
        if value is not None and value == reference:
            self.faulty = False
            return False
        if not same:
            return False
        self.status = True
        if not self.faulty:
            self.count = saturate(self.count)
        self.faulty = True
        return True

    def suspend(self):
        self.suspended = True

    def resume(self):
        self.suspended = False
        self.faulty = False
        self.previous = None

    def enable(self):
        self.enabled = True
        self.resume()

    def disable(self):
        self.enabled = False
        self.faulty = False
        self.previous = None

    def clear_status(self):
        self.status = False


class ShadowCheck:
    """Differences between the voted shadows and the values the next boundary would load."""

    def __init__(self):
        self.sources = set()
        self.ctrl_sources = set()
        self.window = False
        self.ctrl_window = False
        self.visible = False
        self.status = False
        self.count = 0

    def difference(self, key, ctrl=False):
        sources = self.ctrl_sources if ctrl else self.sources
        sources ^= {key}

    def open_window(self, ctrl=False):
        if ctrl:
            self.ctrl_window = True
        else:
            self.window = True

    def close_ctrl_window(self):
        self.ctrl_window = False

    def boundary(self):
        self.sources.clear()
        self.window = False

    def step(self):
        """One bunch clock: set the status while a difference shows and count each new one."""
        visible = bool(self.sources and not self.window) or bool(self.ctrl_sources and not self.ctrl_window)
        if visible and not self.visible:
            self.count = saturate(self.count)
        if visible:
            self.status = True
        self.visible = visible


class I2cTiming:
    """Bunch of each event of a transaction of the testbench's master, as (earliest, latest).

    A bit takes `bit` bunches, the START `start` bunches before the first bit and the STOP `stop` bunches after
    the last. The chip stores a written byte between the fall of SCL after its eighth bit and the rise of the
    ACK clock, and sees every edge up to `detect` bunches late behind its filter.
    """

    def __init__(self, bit=100, start=24, stop=76, detect=8):
        self.bit = bit
        self.start = start
        self.stop_bunches = stop
        self.detect = detect

    def ack(self, begin, index):
        byte = begin + self.start + 9 * self.bit * (index + 2)
        return byte + 8 * self.bit, byte + 8 * self.bit + int(0.52 * self.bit) + self.detect

    def stop(self, begin, nbytes):
        stop = begin + self.start + 9 * self.bit * (nbytes + 2) + self.stop_bunches
        return stop, stop + self.detect

    def fetch(self, begin, index):
        """Byte 0 at the fall of SCL after the read address byte, byte k at the rise of the ACK of byte k - 1."""
        address = begin + self.start + 9 * self.bit * 2 + self.bit
        fetch = address + 8 * self.bit
        if index:
            fetch = address + 9 * self.bit * index + 8 * self.bit + int(0.52 * self.bit)
        return fetch, fetch + self.detect


def field_fetches(address, nbytes):
    """(byte index of the read, index of the byte whose fetch gives its value) for each byte in the feature."""
    fetches = []
    for index in range(nbytes):
        position = (address + index) & 0xFF
        if position not in SIG_AT:
            continue
        name, offset = SIG_AT[position]
        lowest = index - offset
        fetches.append((index, lowest if lowest >= 0 else index))
    return fetches


class SigTimeline:
    """The feature's registers over a run, stepped per bunch clock.

    The run is made twice, once with every uncertain time at its earliest and the table passes at their
    shortest, and once with every time at its latest and the passes at their longest. A read byte is compared
    only where both runs give the same value, and each pass count is given as a range around both runs.
    """

    def __init__(self, build, registers, timing=None):
        self.build = build
        self.timing = timing or I2cTiming()
        self.reset_regs = bytearray(256)
        for _name, address, nbytes, width, reset, _access in registers:
            value = reset & ((1 << width) - 1)
            self.reset_regs[address : address + nbytes] = value.to_bytes(nbytes, "little")
        self.writes = []
        self.reads = []
        self.boundaries = []
        self.table_changes = []
        self.core_resets = []
        self.upsets = []
        self.walker_flips = []
        self.message_flips = []
        self.deposits = []
        self.columns = []
        self.initial_table = b""
        self.fill = (1, 20)
        self.end = 0
        self.notes = []
        self.counter_ranges = []
        self.advances = []

    # Inputs

    def write(self, start, address, nbytes, value):
        self.writes.append((start, address, nbytes, value))

    def read(self, start, address, nbytes):
        self.reads.append((start, address, nbytes))

    def boundary(self, early, late):
        self.boundaries.append((early, late))

    def table_change(self, early, late, image, report):
        self.table_changes.append((early, late, image, report))

    def core_reset(self, early, late):
        self.core_resets.append((early, late))

    def upset(self, bunch, group, effect=None, maybe=False):
        """An upset counted in group "reg" or "shadow"; effect is ("register", address, mask) or ("shadow", key).

        An upset too close to an edge for the compare to settle may give no count (maybe), so only the early run
        counts it.
        """
        self.upsets.append((bunch, group, effect, maybe))

    def walker_flip(self, bunch, bit):
        self.walker_flips.append((bunch, bit))

    def message_flip(self, bunch, bit):
        self.message_flips.append((bunch, bit))

    def deposit(self, bunch, name, value):
        self.deposits.append((bunch, name, value))

    def column(self, bunch):
        self.columns.append(bunch)

    # Runs

    def schedule(self, late):
        """Events of one run by bunch, in the order they act within a bunch."""
        pick = 1 if late else 0
        events = collections.defaultdict(list)

        def add(bunch, order, *item):
            events[int(bunch)].append((order, len(events[int(bunch)]), item))

        for start, address, nbytes, value in self.writes:
            for index in range(nbytes):
                position = (address + index) & 0xFF
                add(self.timing.ack(start, index)[pick], 0, "ack", position, (value >> (8 * index)) & 0xFF, start)
            add(self.timing.stop(start, nbytes)[pick], 5, "stop", start)
        for bunch, name, value in self.deposits:
            add(bunch, 1, "deposit", name, value)
        for bunch, group, effect, maybe in self.upsets:
            if not (late and maybe):
                add(bunch, 2, "upset", group, effect)
        for early_late in self.boundaries:
            add(early_late[pick], 3, "boundary")
        for early, late, image, report in self.table_changes:
            add((early, late)[pick], 4, "table", image, report)
        for early_late in self.core_resets:
            add(early_late[pick], 4, "core_reset")
        for bunch, bit in self.walker_flips:
            add(bunch, 6, "walker_flip", bit)
        for bunch, bit in self.message_flips:
            add(bunch, 6, "message_flip", bit)
        if late:
            for bunch in self.columns:
                add(bunch, 4, "column")
        for bunch in events:
            events[bunch].sort()
        return events

    def fetch_times(self, late):
        times = collections.defaultdict(list)
        for position, (start, address, nbytes) in enumerate(self.reads):
            for index, source in field_fetches(address, nbytes):
                times[self.timing.fetch(start, source)[1 if late else 0]].append((position, index))
        return times

    def run(self, late):
        """Values of every read byte of the feature in one run: {(read, byte index): (name, value)}."""
        events = self.schedule(late)
        fetches = self.fetch_times(late)
        regs = bytearray(self.reset_regs)
        image = register_image(regs, self.build)
        counters = {name: 0 for name in SIG_COUNTERS}
        reg_compare = Compare()
        tab_compare = Compare()
        shadow = ShadowCheck()
        applied = {"CRC_CTRL": 0, "REG_CRC_REF": 0, "TAB_CRC_REF": 0}
        open_transactions = {}
        counted = {}
        values = {"REG_CRC": 0, "TAB_CRC": 0, "REG_CRC_PASSES": 0, "TAB_CRC_PASSES": 0}
        holds = 0

        # Register walker
        walker_start = 3 if late else 1
        position = 0
        running = 0
        poisoned = False
        hold_until = walker_start - 1
        pass_start = walker_start
        holding = False
        resumed_at = -1

        # Table walker, crossing and epoch
        low, high = TABLE_PASS_CYCLES[self.build]
        pass_cycles = high if late else low
        crossing = CROSSING_BUNCHES[1] if late else CROSSING_BUNCHES[0]
        per_bunch = CORE_PER_BUNCH[self.build]
        table = self.initial_table
        progress = 0.0
        table_mixed = False
        held = None
        pending_report = False
        crossing_free = 0
        in_flight = []
        cfg_epoch = 0
        core_epoch = 0
        epoch_seen = []
        walker_epoch = 0
        core_idle_until = -1
        flip_pending = []
        first_fill = self.fill[1 if late else 0]

        results = {}
        last = max([self.end] + list(events) + list(fetches))
        for bunch in range(last + 1):
            changed = False
            if bunch == first_fill:
                pending_report = True
                progress = 0.0
                held = None
            for _order, _index, item in events.get(bunch, []):
                kind = item[0]
                if kind == "ack":
                    _kind, address, data, start = item
                    transaction = open_transactions.setdefault(start, {"ref": set(), "ctrl": None, "image": False})
                    if address in SIG_AT:
                        name, offset = SIG_AT[address]
                        if name in SIG_COUNTERS:
                            counters[name] = 0
                            counted[name] = bunch
                        elif name == "CRC_STATUS":
                            if data & REG_CRC_ERR:
                                reg_compare.clear_status()
                            if data & TAB_CRC_ERR:
                                tab_compare.clear_status()
                            if data & SHADOW_ERR:
                                shadow.status = False
                        elif name in ("CRC_CTRL", "REG_CRC_REF", "TAB_CRC_REF"):
                            width = SIG_FIELD[name][2]
                            regs[address] = data & (((1 << width) - 1) >> (8 * offset)) & 0xFF
                            if name == "CRC_CTRL":
                                transaction["ctrl"] = regs[address]
                            else:
                                # A reference byte suspends its compare until the STOP, which resumes it
                                transaction["ref"].add(name)
                                (reg_compare if name == "REG_CRC_REF" else tab_compare).suspend()
                        continue
                    if address in IMAGE_SET:
                        regs[address] = data
                        changed = True
                        transaction["image"] = True
                        reg_compare.suspend()
                        if not holding:
                            holds += 1
                        holding = True
                        position = 0
                        running = 0
                        poisoned = False
                    if address in SHADOWED_ADDRESSES:
                        shadow.open_window()
                    if address == CTRL_ADDRESS:
                        shadow.open_window(ctrl=True)
                elif kind == "stop":
                    transaction = open_transactions.pop(item[1], None)
                    shadow.close_ctrl_window()
                    if holding:
                        holding = False
                        hold_until = bunch
                        pass_start = bunch + 1
                    if transaction is None:
                        continue
                    before = applied["CRC_CTRL"]
                    for name in transaction["ref"]:
                        address, nbytes, _width = SIG_FIELD[name]
                        applied[name] = int.from_bytes(regs[address : address + nbytes], "little")
                    if transaction["ctrl"] is not None:
                        applied["CRC_CTRL"] = transaction["ctrl"]
                    now = applied["CRC_CTRL"]
                    if before & REG_CHECK and not now & REG_CHECK:
                        reg_compare.disable()
                    if before & TAB_CHECK and not now & TAB_CHECK:
                        tab_compare.disable()
                    if "REG_CRC_REF" in transaction["ref"] or now & ~before & REG_CHECK:
                        reg_compare.enabled = bool(now & REG_CHECK)
                        reg_compare.resume()
                        resumed_at = bunch
                    if "TAB_CRC_REF" in transaction["ref"] or now & ~before & TAB_CHECK:
                        tab_compare.enabled = bool(now & TAB_CHECK)
                        tab_compare.resume()
                        cfg_epoch ^= 1
                        epoch_seen.append((bunch + 1, cfg_epoch))
                elif kind == "deposit":
                    counters[item[1]] = item[2]
                    if item[1] == "CNT_REG_CRC_ERR":
                        reg_compare.count = item[2]
                    elif item[1] == "CNT_TAB_CRC_ERR":
                        tab_compare.count = item[2]
                    elif item[1] == "CNT_SHADOW_ERR":
                        shadow.count = item[2]
                elif kind == "upset":
                    _kind, group, effect = item
                    name = "CNT_SEU_REG" if group == "reg" else "CNT_SEU_SHADOW"
                    if counted.get((group, "upset")) != bunch:
                        counted[(group, "upset")] = bunch
                        counters[name] = saturate(counters[name])
                    if effect is None:
                        continue
                    if effect[0] == "register":
                        _register, address, mask = effect[:3]
                        regs[address] ^= mask
                        if address in IMAGE_SET:
                            changed = True
                        if address in SHADOWED_ADDRESSES:
                            shadow.difference(("register", address, mask))
                        if address == CTRL_ADDRESS:
                            shadow.difference(("register", address, mask), ctrl=True)
                        for name in ("REG_CRC_REF", "TAB_CRC_REF", "CRC_CTRL"):
                            field_address, nbytes, _width = SIG_FIELD[name]
                            if field_address <= address < field_address + nbytes:
                                applied[name] = int.from_bytes(regs[field_address : field_address + nbytes],
                                                               "little")
                    else:
                        shadow.difference(effect[1], ctrl=effect[1][0] == "CTRL_APPLIED")
                elif kind == "boundary":
                    shadow.boundary()
                elif kind == "table":
                    _kind, new_table, report = item
                    if report:
                        pending_report = True
                        progress = 0.0
                        held = None
                        table_mixed = False
                    elif new_table != table:
                        table_mixed = True
                    table = new_table
                elif kind == "core_reset":
                    core_idle_until = bunch + 12
                    progress = 0.0
                    held = None
                    table_mixed = False
                elif kind == "column":
                    progress -= DRAIN_CYCLES * TABLE_CHANNELS[self.build] + 16
                elif kind == "walker_flip":
                    poisoned = True
                elif kind == "message_flip":
                    flip_pending.append(item[1])
            if changed:
                image = register_image(regs, self.build)

            # Register walker
            if not holding and bunch > hold_until:
                running = zlib.crc32(image[position : position + 1], running)
                position += 1
                if position == REG_PASS:
                    result = None if poisoned else running
                    values["REG_CRC"] = result
                    values["REG_CRC_PASSES"] += 1
                    if applied["CRC_CTRL"] & REG_CHECK and pass_start > resumed_at:
                        reg_compare.result(result, applied["REG_CRC_REF"])
                    position = 0
                    running = 0
                    poisoned = False
                    pass_start = bunch + 1

            # Table walker: a changed epoch restarts the pass
            while epoch_seen and epoch_seen[0][0] <= bunch:
                core_epoch = epoch_seen.pop(0)[1]
            if walker_epoch != core_epoch and bunch > core_idle_until:
                walker_epoch = core_epoch
                progress = 0.0
                held = None
                table_mixed = False
            if bunch > core_idle_until and held is None:
                progress += per_bunch
                if progress >= pass_cycles:
                    held = (None if table_mixed else signature(table), walker_epoch)
                    table_mixed = False

            # Crossing: a write report goes ahead of a result
            if bunch >= crossing_free:
                message = None
                if pending_report:
                    message = ("report", None, None)
                    pending_report = False
                elif held is not None:
                    # The walker starts again within the bunch clock of the handover, so the early run keeps the
                    # cycles past the end of the pass
                    message = ("result", held[0], held[1])
                    held = None
                    progress = 0.0 if late else max(0.0, progress - pass_cycles)
                if message is not None:
                    if flip_pending and message[1] is not None:
                        message = (message[0], message[1] ^ (1 << flip_pending.pop(0)), message[2])
                    elif flip_pending:
                        flip_pending.pop(0)
                    in_flight.append((bunch + crossing, message))
                    crossing_free = bunch + crossing + 1
            while in_flight and in_flight[0][0] <= bunch:
                kind, value, epoch = in_flight.pop(0)[1]
                if kind == "report":
                    tab_compare.suspend()
                    continue
                values["TAB_CRC"] = value
                values["TAB_CRC_PASSES"] += 1
                if applied["CRC_CTRL"] & TAB_CHECK and epoch == cfg_epoch:
                    tab_compare.result(value, applied["TAB_CRC_REF"])

            # Shadow check and the counters that follow the compares
            shadow.step()
            for name, source in (("CNT_REG_CRC_ERR", reg_compare), ("CNT_TAB_CRC_ERR", tab_compare),
                                 ("CNT_SHADOW_ERR", shadow)):
                if counted.get(name) == bunch:
                    source.count = 0
                counters[name] = source.count

            # Snapshot for the reads fetched in this bunch
            for read, index in fetches.get(bunch, []):
                state = dict(values)
                state.update(counters)
                state["CRC_STATUS"] = int(reg_compare.status) | int(tab_compare.status) << 1 | int(shadow.status) << 2
                for name in ("CRC_CTRL", "REG_CRC_REF", "TAB_CRC_REF"):
                    address, nbytes, _width = SIG_FIELD[name]
                    state[name] = int.from_bytes(regs[address : address + nbytes], "little")
                state["holds"] = holds
                results[(read, index)] = state
        final = dict(counters)
        final["CRC_STATUS"] = int(reg_compare.status) | int(tab_compare.status) << 1 | int(shadow.status) << 2
        return results, final

    def predict(self):
        """Bytes of every read in the feature's range, their known mask, and a range for each pass count.

        Returns (reads, ranges, final): reads maps a read's position to (value, mask) over its bytes, ranges
        lists (read position, byte index, low, span) of the pass counts, each checked within low .. low + span
        modulo 256, and final holds the counters and status after the run. A counter that an upset near an edge
        leaves open goes into counter_ranges in the same form, modulo 65,536. The advance of each pass count
        from one read to the next goes into advances as (first read, byte index, second read, byte index, low,
        span), which stays narrow where the count itself is too uncertain to check.
        """
        if not any(sig_address((address + index) & 0xFF) for _start, address, nbytes in self.reads
                   for index in range(nbytes)):
            return {}, [], {}
        early, final = self.run(late=False)
        late, final_late = self.run(late=True)
        reads = {}
        ranges = []
        previous = {}
        for position, (start, address, nbytes) in enumerate(self.reads):
            value = 0
            mask = 0
            for index, source in field_fetches(address, nbytes):
                name, offset = SIG_AT[(address + index) & 0xFF]
                first, second = early[(position, source)], late[(position, source)]
                if name in PASS_COUNTS:
                    if name in previous:
                        self.advance(previous[name], (position, index, first, second), name)
                    previous[name] = (position, index, first, second)
                    slack = 2 + 2 * max(first["holds"], second["holds"]) if name == "REG_CRC_PASSES" else 2
                    low = min(first[name], second[name]) - slack
                    high = max(first[name], second[name]) + slack
                    if high - low < 255:
                        ranges.append((position, index, max(low, 0) % 256, high - max(low, 0)))
                    else:
                        self.notes.append(f"bunch {start}: {name} range {low} to {high} too wide to check")
                    continue
                a, b = first[name], second[name]
                if name in SIG_COUNTERS and a is not None and b is not None and a != b:
                    if offset == 0 and index + 1 < nbytes:
                        self.counter_ranges.append((position, index, min(a, b), abs(a - b)))
                    continue
                if a is None or b is None or a != b:
                    self.notes.append(f"bunch {start}: {name} not settled at its read ({a} or {b}), not compared")
                    continue
                value |= ((a >> (8 * offset)) & 0xFF) << (8 * index)
                mask |= 0xFF << (8 * index)
            reads[position] = (value, mask)
        for name in final:
            if final[name] != final_late[name]:
                final[name] = None
        return reads, ranges, final

    def advance(self, before, after, name):
        """Range of a pass count's advance between two reads, from both runs, with the slack of each read."""
        position, index, first, second = before
        next_position, next_index, next_first, next_second = after
        early = next_first[name] - first[name]
        late = next_second[name] - second[name]
        held = max(next_first["holds"] - first["holds"], next_second["holds"] - second["holds"])
        slack = 2 + 2 * held if name == "REG_CRC_PASSES" else 2
        low = max(min(early, late) - slack, 0)
        high = max(early, late) + slack
        if high - low < 255:
            self.advances.append((position, index, next_position, next_index, low, high - low))
        else:
            self.notes.append(f"{name} advance from read {position} to read {next_position} ({low} to {high}) "
                              f"too wide to check")
