#!/usr/bin/env python3
# Readback signature and upset stimulus cases

import argparse
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy  # noqa: E402
from gen_cases import check, spaced_events, stats_control, stats_events, wait_quiet  # noqa: E402
from gr_model import (  # noqa: E402
    CHANNELS,
    CORE_PER_BUNCH,
    PED_RESET,
    REG,
    TARGET_PED,
    TARGET_STATS,
    Model,
    Stimulus,
    run_model,
    write_outputs,
)
from gr_sig_model import (  # noqa: E402
    REG_CHECK,
    SIG_FIELD,
    TAB_CHECK,
    I2cTiming,
    register_image,
    signature,
    table_image,
    tp_words_of,
)
from gr_stim import I2C_BUS_FREE_BUNCHES, Scenario, column_bunches, i2c_write_stop  # noqa: E402
from gr_tp_model import Settings  # noqa: E402

CASES = {}
TIMING = I2cTiming()

# Bunch clocks from an upset or a table change to its declared fault, with the fetch of a read's first byte
REG_FAULT_BUNCHES = 128
TABLE_FAULT_BUNCHES = 400
SHADOW_FAULT_BUNCHES = 6
FIRST_FETCH = TIMING.fetch(0, 0)[0]

# Readout load: one event every LOAD_SPACING bunches, about the column period at 8 bits with 40 channels
LOAD_BUNCHES = 12000
LOAD_SPACING = 160

# Pass timing: idle bunches before the load, then events every channel hit for LOAD_BUNCHES at 8 bits, one per
# column period at the top (2 (RAMP_RESET + RAMP_SETTLE + 2^R + 2) + C + 4 core cycles), while a statistics run
# that needs far more events than the load gives stays in progress
IDLE_BUNCHES = 3000
TIMES_RESOLUTION = 8
COLUMN_PERIOD = math.ceil((2 * (40 + 40 + (1 << TIMES_RESOLUTION) + 2) + CHANNELS + 4) / CORE_PER_BUNCH)
TIMES_STATS_K = 10

# Charges at 12-bit weight just below full scale at 8 bits, so that every ramp runs almost to its end
NEAR_FULL_SCALE = (3900, 4040)

# Subtraction and suppression for both gains, so that the stream reads the table for every drained channel
PED_EVERY_USE = 0xF

# Single upsets: register fields with their widths, and shadow bits that stay clear of the unused copy bits
REGISTER_TARGETS = ["CTRL", "LATENCY", "WINDOW", "DEPTH", "TRIG_CTRL", "BC0_OFFSET", "RATE_WINDOW", "RATE_LIMIT",
                    "AQ_HIGH_WATER", "UPLINK_GAP", "CH_MASK", "RESOLUTION", "RAMP_RESET", "RAMP_SETTLE", "PED_CTRL",
                    "TRUNC_LIMIT", "DERAND_HW", "FE_SETTLE", "ADC_SETTLE", "HOLD_LIMIT", "IND_ADDR", "IND_DATA",
                    "CRC_CTRL", "REG_CRC_REF", "TAB_CRC_REF", "TP_CTRL", "FINE_CTRL", "GAIN_CTRL"]
SHADOW_BITS = {"BX_SHADOW": 160, "CORE_SHADOW": 120, "CTRL_APPLIED": 3, "TP_SHADOW": 7}

# Double upsets: a bit of BC0_OFFSET (used only at a BC0 or RESYNC, and none follows) and a HOLD_LIMIT bit of
# the bunch shadows, which the continuous build never uses
DOUBLE_REGISTER = ("BC0_OFFSET", 10)
DOUBLE_SHADOW = ("BX_SHADOW", 5)
DOUBLE_COPIES = 0b011


def case(seed):
    def register(function):
        CASES[function.__name__.removeprefix("case_")] = (function, seed)
        return function

    return register


# Images the generator writes as references


def written_registers(writer, until=None):
    """Register bytes after the writes of the stimulus so far, from a model's register file."""
    model = Model(Stimulus())
    for bunch, _index, text in sorted(writer.lines):
        fields = text.split()
        if fields[1] != "wr" or (until is not None and bunch > until):
            continue
        model.write_bytes(int(fields[2], 16), int(fields[3]), int(fields[4], 16))
    return model.regs


def register_signature(writer, flips=()):
    regs = written_registers(writer)
    for name, bit in flips:
        regs[REG[name][0] + bit // 8] ^= 1 << bit % 8
    return signature(register_image(regs))


def default_table():
    return [PED_RESET] * (2 * CHANNELS), tp_words_of(Settings())


def table_signature(entries=None, tp_words=None):
    default_entries, default_words = default_table()
    return signature(table_image(entries or default_entries, tp_words or default_words))


# Feature accesses


def write_reference(scenario, register, value):
    scenario.cursor = scenario.writer.write(scenario.cursor, register, value) + 100
    return scenario.cursor


def enable_checks(scenario, reg_reference=None, tab_reference=None, checks=REG_CHECK | TAB_CHECK):
    """References, each in one transaction, then CRC_CTRL."""
    if reg_reference is not None:
        write_reference(scenario, "REG_CRC_REF", reg_reference)
    if tab_reference is not None:
        write_reference(scenario, "TAB_CRC_REF", tab_reference)
    scenario.cursor = scenario.writer.write(scenario.cursor, "CRC_CTRL", checks) + 100
    return scenario.cursor


def read_feature(scenario, bunch=None):
    """Every register of the feature in one read; returns its start."""
    start = max(scenario.cursor, bunch or 0)
    scenario.cursor = scenario.writer.read(start, "CNT_SEU_REG", 32) + 100
    return start


def read_register_signature(scenario):
    """REG_CRC, REG_CRC_REF and both pass counts in one read."""
    scenario.cursor = scenario.writer.read(scenario.cursor, "REG_CRC", 10) + 100


def read_passes(scenario, bunch=None):
    """REG_CRC_PASSES and TAB_CRC_PASSES in one read."""
    start = max(scenario.cursor, bunch or 0)
    scenario.cursor = scenario.writer.read(start, "REG_CRC_PASSES", 2) + 100
    return start


def read_status_at(scenario, fetch):
    """A one-byte read of CRC_STATUS whose byte is fetched at a given bunch; returns its start."""
    start = fetch - FIRST_FETCH
    if start < scenario.cursor:
        raise ValueError(f"CRC_STATUS read for bunch {fetch} would start before the bus is free")
    scenario.cursor = scenario.writer.read(start, "CRC_STATUS") + 100
    return start


def finish(scenario):
    """The feature's registers once the last frame is out, then the end line."""
    quiet = scenario.last_activity + 1000 + scenario.columns * column_bunches(scenario.resolution)
    read_feature(scenario, quiet)
    scenario.writer.end(scenario.cursor, 20000)


def traffic(scenario, start, count, spacing=600):
    bunch = spaced_events(scenario, start, count, scenario.latency, spacing)
    scenario.accept(bunch, columns=0)
    return bunch + 100


def start_run(scenario, latency=4, settings=()):
    scenario.resolution = 10
    scenario.latency = latency
    return scenario.prologue([("LATENCY", latency), ("RESOLUTION", 10), *settings])


# Upsets in traffic


def single_upsets(scenario, first, count, spacing):
    """A sample of single upsets of register and shadow copies at mid-bunch; returns the counts of each group."""
    rng = scenario.rng
    counts = {"reg": 0, "shadow": 0}
    bunch = first
    for _ in range(count):
        if rng.random() < 0.6:
            target = rng.choice(REGISTER_TARGETS)
            bit = rng.randrange(REG[target][2])
            group = "reg"
        else:
            target = rng.choice(list(SHADOW_BITS))
            bit = rng.randrange(SHADOW_BITS[target])
            group = "shadow"
        scenario.writer.upset(bunch, target, bit, 1 << rng.randrange(3), offset=rng.uniform(4.0, 21.0))
        counts[group] += 1
        bunch += spacing + rng.randrange(spacing)
    return counts, bunch


@case(seed=100)
def case_sig_upsets(scenario):
    start = start_run(scenario)
    enable_checks(scenario, register_signature(scenario.writer), table_signature())
    first = scenario.cursor + 200
    counts, last = single_upsets(scenario, first, 40, 150)
    traffic(scenario, first, 10, spacing=(last - first) // 10)
    scenario.cursor = max(scenario.cursor, last + 500)
    finish(scenario)
    return {"frames": 11, "final": {"CNT_SEU_REG": counts["reg"], "CNT_SEU_SHADOW": counts["shadow"],
                                    "CRC_STATUS": 0, "CNT_REG_CRC_ERR": 0, "CNT_TAB_CRC_ERR": 0,
                                    "CNT_SHADOW_ERR": 0}, "start": start}


@case(seed=101)
def case_sig_two_upsets(scenario):
    start_run(scenario)
    writer = scenario.writer
    first = scenario.cursor + 200

    # Two copies of different registers in one bunch count once, and so do a register and a shadow once each
    writer.upset(first, "LATENCY", 3, 0b001)
    writer.upset(first, "CH_MASK", 40, 0b100)
    writer.upset(first + 100, "RATE_LIMIT", 2, 0b010)
    writer.upset(first + 100, "BX_SHADOW", 70, 0b001)

    # Upsets in consecutive bunches count once each
    writer.upset(first + 200, "TRIG_CTRL", 1, 0b100)
    writer.upset(first + 201, "TRIG_CTRL", 1, 0b010)
    traffic(scenario, first - 100, 4)
    scenario.cursor = max(scenario.cursor, first + 3000)
    read_feature(scenario)

    # An upset just before an edge may settle too late to be seen, so it adds at most one
    writer.upset(scenario.cursor + 100, "DEPTH", 2, 0b001, offset=24.6)
    writer.upset(scenario.cursor + 200, "BX_SHADOW", 90, 0b010, offset=24.8)
    scenario.cursor += 300
    finish(scenario)
    return {"frames": 5, "final": {"CRC_STATUS": 0}, "counter_ranges": 2}


@case(seed=102)
def case_sig_double_reg(scenario):
    start_run(scenario)
    reference = register_signature(scenario.writer)
    enable_checks(scenario, reference, checks=REG_CHECK)
    name, bit = DOUBLE_REGISTER

    # The double upset lands while the status read is under way, whose byte is fetched once three passes are over
    upset = scenario.cursor + 4000
    traffic(scenario, scenario.cursor + 200, 3)
    scenario.writer.upset(upset, name, bit, DOUBLE_COPIES)
    read_status_at(scenario, upset + REG_FAULT_BUNCHES)
    scenario.cursor = scenario.writer.read(scenario.cursor, name) + 100
    finish(scenario)
    return {
        "frames": 4,
        "final": {"CNT_SEU_REG": 1, "CNT_REG_CRC_ERR": 1, "CRC_STATUS": 1, "CNT_SHADOW_ERR": 0},
        "status_reads": [1],
        "reg_crc": register_signature(scenario.writer, [DOUBLE_REGISTER]),
    }


@case(seed=103)
def case_sig_double_shadow(scenario):
    start_run(scenario)
    enable_checks(scenario, register_signature(scenario.writer), checks=REG_CHECK)
    target, bit = DOUBLE_SHADOW
    upset = scenario.cursor + 4000
    traffic(scenario, scenario.cursor + 200, 3)
    scenario.writer.upset(upset, target, bit, DOUBLE_COPIES)
    read_status_at(scenario, upset + SHADOW_FAULT_BUNCHES)
    finish(scenario)
    return {
        "frames": 4,
        "final": {"CNT_SEU_SHADOW": 1, "CNT_SHADOW_ERR": 1, "CRC_STATUS": 4, "CNT_REG_CRC_ERR": 0},
        "status_reads": [4],
    }


@case(seed=104)
def case_sig_walker(scenario):
    start_run(scenario)
    enable_checks(scenario, register_signature(scenario.writer), table_signature())
    writer = scenario.writer
    first = scenario.cursor + 500

    # Flips of the register walker's state and of results waiting in the table crossing, far enough apart
    # for each to spoil one pass only
    for index in range(6):
        writer.walkflip(first + 400 * index + 17 * index, (7 * index + 3) % 32)
    for index in range(4):
        writer.msgflip(first + 3000 + 900 * index, (11 * index + 5) % 32)
    traffic(scenario, first, 6, spacing=1000)
    scenario.cursor = max(scenario.cursor, first + 7000)
    finish(scenario)
    return {"frames": 7, "final": {"CRC_STATUS": 0, "CNT_REG_CRC_ERR": 0, "CNT_TAB_CRC_ERR": 0},
            "reg_crc": register_signature(writer), "tab_crc": table_signature()}


def table_flip_case(scenario, flip):
    start_run(scenario)
    enable_checks(scenario, tab_reference=table_signature(), checks=TAB_CHECK)
    change = scenario.cursor + 4000
    traffic(scenario, scenario.cursor + 200, 3)
    flip(change)
    read_status_at(scenario, change + TABLE_FAULT_BUNCHES)
    return change


@case(seed=105)
def case_sig_ped_flip(scenario):
    index, bit = CHANNELS + 7, 37
    table_flip_case(scenario, lambda bunch: scenario.writer.pedflip(bunch, index, bit))
    scenario.indirect_read(TARGET_PED, index)
    finish(scenario)
    entries, words = default_table()
    entries[index] ^= 1 << bit
    return {"frames": 4, "final": {"CNT_TAB_CRC_ERR": 1, "CRC_STATUS": 2, "CNT_SEU_REG": 0},
            "status_reads": [2], "tab_crc": table_signature(entries, words)}


@case(seed=106)
def case_sig_tp_flip(scenario):
    index, bit = 21, 9
    table_flip_case(scenario, lambda bunch: scenario.writer.tpflip(bunch, index, bit))
    scenario.indirect_read(3, index)
    finish(scenario)
    entries, words = default_table()
    words[index] ^= 1 << bit
    return {"frames": 4, "final": {"CNT_TAB_CRC_ERR": 1, "CRC_STATUS": 2}, "status_reads": [2],
            "tab_crc": table_signature(entries, words)}


@case(seed=107)
def case_sig_settings(scenario):
    start_run(scenario)
    writer = scenario.writer
    enable_checks(scenario, register_signature(writer), checks=REG_CHECK)

    # A multi-byte write whose bytes fall many passes apart, then other settings and a phase boundary
    scenario.cursor = writer.write(scenario.cursor, "CH_MASK", 0x8000_0000_0000_0001) + 100
    scenario.cursor = writer.write(scenario.cursor, "RATE_WINDOW", 20000) + 100
    writer.command(scenario.cursor, "RESYNC")
    scenario.cursor += 200
    traffic(scenario, scenario.cursor, 3)

    # Reference written once the settings are done, as the procedure asks
    read_register_signature(scenario)
    write_reference(scenario, "REG_CRC_REF", register_signature(writer))
    read_register_signature(scenario)

    # A reference in two transactions: the first half stays wrong for many passes and declares a fault,
    # which the second half ends; the status is then cleared
    reference = register_signature(writer)
    scenario.cursor = writer.write(scenario.cursor, 0x8C, reference & 0xFFFF ^ 0x0100, nbytes=2) + 3000
    scenario.cursor = writer.write(scenario.cursor, 0x8C, reference & 0xFFFF, nbytes=2) + 1000
    scenario.cursor = writer.write(scenario.cursor, "CRC_STATUS", 1) + 1000
    finish(scenario)
    return {"frames": 4, "final": {"CNT_REG_CRC_ERR": 1, "CRC_STATUS": 0, "CNT_SHADOW_ERR": 0},
            "reg_crc": reference}


@case(seed=108)
def case_sig_stats(scenario):
    latency = 6
    resolution = 10
    k = 4
    scenario.resolution = resolution
    scenario.prologue([("LATENCY", latency), ("RESOLUTION", resolution)])
    enable_checks(scenario, register_signature(scenario.writer), table_signature())
    means = numpy.array([200.0 + 9 * channel for channel in range(CHANNELS)])
    sigmas = numpy.array([1.0 + (channel % 5) for channel in range(CHANNELS)])

    scenario.indirect_write_at(TARGET_STATS, 1, 0xFFFF)
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(k, 0, start=True))
    bunch, codes = stats_events(scenario, scenario.cursor, (1 << k) + 1, latency, resolution, means, sigmas, 300)
    wait_quiet(scenario, bunch, resolution, (1 << k) + 1)
    scenario.cursor += 3000
    scenario.indirect_read(TARGET_STATS, 0)

    # The new reference is the table that the model holds once the run has ended
    scenario.writer.end(scenario.cursor, 20000)
    path = f"/tmp/gen_sig_cases_{os.getpid()}.stim"
    scenario.writer.save(path)
    ideal = run_model(path)[0]
    os.remove(path)
    new_reference = signature(table_image(ideal.ped, tp_words_of(ideal.tp.settings)))
    scenario.writer.lines = [line for line in scenario.writer.lines if line[2].split()[1] != "end"]
    write_reference(scenario, "TAB_CRC_REF", new_reference)
    scenario.cursor += 1000
    finish(scenario)
    return {"frames": (1 << k) + 1, "final": {"CRC_STATUS": 0, "CNT_TAB_CRC_ERR": 0, "CNT_REG_CRC_ERR": 0},
            "tab_crc": new_reference}


@case(seed=109)
def case_sig_load(scenario):
    latency = 20
    scenario.resolution = 8
    scenario.prologue([("LATENCY", latency), ("RESOLUTION", 8)])
    enable_checks(scenario, register_signature(scenario.writer), table_signature())

    # Every bunch hit on many channels and accepted back to back, while the passes go on
    rng = scenario.rng
    first = scenario.cursor + 100
    accepts = 0
    for bunch in range(first, first + LOAD_BUNCHES, LOAD_SPACING):
        scenario.hit(bunch, rng.sample(range(CHANNELS), 40))
        scenario.accept(bunch + latency)
        accepts += 1
    read_passes(scenario, first + 200)
    read_passes(scenario)
    finish(scenario)
    return {"frames": accepts, "final": {"CRC_STATUS": 0, "CNT_TAB_CRC_ERR": 0, "CNT_REG_CRC_ERR": 0},
            "tab_crc": table_signature()}


@case(seed=110)
def case_sig_sreset(scenario):
    start_run(scenario, latency=10)
    writer = scenario.writer
    enable_checks(scenario, register_signature(writer), table_signature())
    bunch = traffic(scenario, scenario.cursor + 100, 3)
    for bits in (1, 2):
        quiet = max(scenario.cursor, bunch + 3 * column_bunches(10) + 500)
        writer.write(quiet, "SOFT_RESET", bits)

        # The next access starts as soon as the bus is free after the STOP
        scenario.cursor = quiet + i2c_write_stop(1) + I2C_BUS_FREE_BUNCHES + 8
        scenario.cursor = writer.read(scenario.cursor, "CRC_CTRL", 6) + 100
        bunch = traffic(scenario, scenario.cursor, 3)
    scenario.cursor = max(scenario.cursor, bunch + 3 * column_bunches(10) + 500)
    finish(scenario)
    return {"frames": 12, "columns": 9, "final": {"CRC_STATUS": 0, "CNT_TAB_CRC_ERR": 0, "CNT_REG_CRC_ERR": 0},
            "reg_crc": register_signature(writer), "tab_crc": table_signature()}


@case(seed=111)
def case_sig_saturation(scenario):
    start_run(scenario)
    writer = scenario.writer
    enable_checks(scenario, register_signature(writer), table_signature())
    bunch = scenario.cursor + 200
    for name, value in (("CNT_SEU_REG", 65533), ("CNT_SEU_SHADOW", 65532), ("CNT_SHADOW_ERR", 65534),
                        ("CNT_REG_CRC_ERR", 65534), ("CNT_TAB_CRC_ERR", 65534)):
        writer.setcount(bunch, name, value)

    # Three faults of each kind: each double upset or flip is undone by the next one
    name, bit = DOUBLE_REGISTER
    target, shadow_bit = DOUBLE_SHADOW
    for index in range(5):
        at = bunch + 100 + 600 * index
        writer.upset(at, name, bit, DOUBLE_COPIES)
        writer.upset(at + 50, target, shadow_bit, DOUBLE_COPIES)
        writer.pedflip(at + 60, 3, 12)
    scenario.cursor = max(scenario.cursor, bunch + 4000)
    read_feature(scenario)

    # A write to either byte of a counter clears it
    scenario.cursor = writer.write(scenario.cursor, REG["CNT_SEU_REG"][0] + 1, 0, nbytes=1) + 100
    finish(scenario)
    return {"frames": 0, "final": {"CNT_SEU_REG": 0, "CNT_SEU_SHADOW": 65535, "CNT_SHADOW_ERR": 65535,
                                   "CNT_REG_CRC_ERR": 65535, "CNT_TAB_CRC_ERR": 65535, "CRC_STATUS": 7}}


@case(seed=113)
def case_sig_pass_times(scenario):
    latency = 20
    scenario.resolution = TIMES_RESOLUTION
    scenario.prologue([("LATENCY", latency), ("RESOLUTION", TIMES_RESOLUTION), ("PED_CTRL", PED_EVERY_USE)])
    enable_checks(scenario, register_signature(scenario.writer), table_signature())

    # Idle passes, with the pass counts read once on the way
    idle_end = scenario.cursor + IDLE_BUNCHES
    read_passes(scenario)
    scenario.cursor = max(scenario.cursor, idle_end)

    # Statistics run on every channel, then every channel hit in every column period
    scenario.indirect_write_at(TARGET_STATS, 1, (1 << CHANNELS) - 1)
    scenario.indirect_write_at(TARGET_STATS, 0, stats_control(TIMES_STATS_K, 0, start=True))
    first = scenario.cursor + 100
    accepts = 0
    for bunch in range(first, first + LOAD_BUNCHES, COLUMN_PERIOD):
        charges = [scenario.rng.randint(*NEAR_FULL_SCALE) for _ in range(CHANNELS)]
        scenario.hit(bunch, range(CHANNELS), charges=charges)
        scenario.accept(bunch + latency)
        accepts += 1
    read_passes(scenario, first + 200)
    read_passes(scenario, first + LOAD_BUNCHES // 2)

    # Show the statistics run still in progress after the load
    scenario.cursor = max(scenario.cursor, first + LOAD_BUNCHES)
    scenario.indirect_read(TARGET_STATS, 0)
    finish(scenario)
    return {"frames": accepts, "final": {"CRC_STATUS": 0, "CNT_TAB_CRC_ERR": 0, "CNT_REG_CRC_ERR": 0,
                                         "CNT_SHADOW_ERR": 0},
            "reg_crc": register_signature(scenario.writer), "tab_crc": table_signature()}


# Checks of each case against its intent


def feature_field(ideal, start, name):
    """Value and known mask of one register in the read that starts at start."""
    address, nbytes, _width = SIG_FIELD[name]
    for read_start, first, count, value, mask in ideal.read_results:
        if read_start == start and first <= address and address + nbytes <= first + count:
            shift = 8 * (address - first)
            field = (1 << 8 * nbytes) - 1
            return (value >> shift) & field, (mask >> shift) & field
    return None, 0


def sig_check(name, expect, ideal, estimate, comparison):
    errors = check(name, expect, ideal, estimate, comparison)
    for counter, value in expect.get("final", {}).items():
        if ideal.sig_final.get(counter) != value:
            errors.append(f"{counter} ends at {ideal.sig_final.get(counter)}, expected {value}")
    feature_reads = [start for start, address, count, *_rest in ideal.read_results if address == 0x7C and count == 32]
    if not feature_reads:
        errors.append("no read of the feature's registers")
    else:
        last = feature_reads[-1]
        for register, key in (("REG_CRC", "reg_crc"), ("TAB_CRC", "tab_crc")):
            if key not in expect:
                continue
            value, mask = feature_field(ideal, last, register)
            if mask != 0xFFFFFFFF or value != expect[key]:
                errors.append(f"{register} at the last read {value:08x} (mask {mask:08x}), expected {expect[key]:08x}")
        for register in ("CRC_STATUS", "REG_CRC", "TAB_CRC"):
            if feature_field(ideal, last, register)[1] == 0:
                errors.append(f"{register} is not known at the last read")
    status = [feature_field(ideal, start, "CRC_STATUS") for start, address, count, *_rest in ideal.read_results
              if address == REG["CRC_STATUS"][0] and count == 1]
    if "status_reads" in expect and [value if mask else None for value, mask in status] != expect["status_reads"]:
        errors.append(f"CRC_STATUS reads {status}, expected {expect['status_reads']}")
    if not ideal.sig_ranges:
        errors.append("no pass count is checked")
    counter_ranges = sum(1 for *_rest, nbytes, _low, _span in ideal.sig_ranges if nbytes == 2)
    if counter_ranges != expect.get("counter_ranges", 0):
        errors.append(f"{counter_ranges} counters read as ranges, expected {expect.get('counter_ranges', 0)}")
    return errors


def main():
    parser = argparse.ArgumentParser(description="Generate the readback signature stimulus cases")
    parser.add_argument("--out", default="dv/tests/cases", help="folder of the stimulus files")
    parser.add_argument("--model-out", default="build/model", help="folder of the model outputs")
    parser.add_argument("--case", action="append", help="case name (default: every case)")
    args = parser.parse_args()

    names = args.case or list(CASES)
    failures = 0
    for name in names:
        if name not in CASES:
            print(f"gen_sig_cases: unknown case {name}")
            failures += 1
            continue
        function, seed = CASES[name]
        scenario = Scenario(name, f"dv/model/gen_sig_cases.py --case {name} (seed {seed})", seed)
        expect = function(scenario)
        path = os.path.join(args.out, f"{name}.stim")
        size = scenario.writer.save(path)
        ideal, estimate, comparison = run_model(path)
        write_outputs(os.path.join(args.model_out, name), path, ideal, estimate, comparison, False)
        errors = sig_check(name, expect, ideal, estimate, comparison)
        if size >= 1 << 20:
            errors.append(f"{path} is {size} bytes, over 1 MB")
        final = ideal.sig_final
        print(f"  {'PASS' if not errors else 'FAIL'}  {name:20s} {len(ideal.events):4d} frames  end {ideal.stim.end}  "
              f"seu {final.get('CNT_SEU_REG')}/{final.get('CNT_SEU_SHADOW')}  status {final.get('CRC_STATUS')}  "
              f"{size} bytes", flush=True)
        for error in errors:
            print(f"        {error}")
        failures += bool(errors)
    print(f"{'PASS' if not failures else 'FAIL'}: gen_sig_cases ({len(names) - failures}/{len(names)} cases)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
