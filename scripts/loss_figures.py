#!/usr/bin/env python3
"""Loss target figures."""

import argparse
import re
import sys
from pathlib import Path

FRAMES = re.compile(r"^tb_cont_top: (\d+) frames, (\d+) words, (\d+) lost ", re.MULTILINE)
LINK = re.compile(r"^tb_tp_rx: CNT_TP_LOST (\d+) at the last read, \d+ words with a lost closure, "
                  r"(\d+) mismatching words$", re.MULTILINE)
INTERP_FRAMES = re.compile(r"^tb_cont_top: (\d+) frames with the interpolator, (\d+) of them not compared",
                           re.MULTILINE)
STAMPS = re.compile(r"^tb_cont_top: (\d+) hit channel words, (\d+) with a stamp, (\d+) at 0x800, "
                    r"(\d+) words differing from the model$", re.MULTILINE)
OTHERS = re.compile(r"^tb_cont_top: (\d+) channel words without a hit, (\d+) of them at 0x800$", re.MULTILINE)
DIFFERING = re.compile(r"^ERROR [^:]*: frame \d+ (?:\(event \d+\) )?differs ", re.MULTILINE)
COUNTER = re.compile(r"^[\d.]+ ns: counter at ([0-9a-f]{2}) reads (\d+), within (\d+) to (\d+)$", re.MULTILINE)
PASS_RANGE = re.compile(r"^(ERROR )?[\d.]+ ns: register at (9[01]) reads (\d+), "
                        r"(?:within|the model allows) (\d+) to (\d+) ", re.MULTILINE)
PASS_ADVANCE = re.compile(r"^(ERROR )?[\d.]+ ns: pass count at (9[01]) from bunch (\d+) to bunch (\d+) advanced by "
                          r"(\d+), (?:within|the model allows) (\d+) to (\d+) ", re.MULTILINE)
FEATURE = re.compile(r"^tb_cont_top: feature read at bunch (\d+) from ([0-9a-f]{2}): ([0-9a-f]+)$", re.MULTILINE)

FINE_COUNTERS = {"72": "CNT_FINE_BAD_TAPS", "74": "CNT_FINE_NO_STAMP", "76": "CNT_FINE_NO_BUNCH",
                 "78": "CNT_FINE_LOCK_LOSS"}
GAIN_LOW_COUNTER = "7a"

RUNS = ("wilkinson", "interp", "auto", "checks")

# Feature registers: address and bytes, all 0 at the end of the checks run but for the signatures
FEATURE_FIRST = 0x7C
FEATURE_FIELDS = {"CNT_SEU_REG": (0x7C, 2), "CNT_SEU_SHADOW": (0x7E, 2), "CNT_SHADOW_ERR": (0x80, 2),
                  "CNT_REG_CRC_ERR": (0x82, 2), "CNT_TAB_CRC_ERR": (0x84, 2), "CRC_CTRL": (0x86, 1),
                  "CRC_STATUS": (0x87, 1), "REG_CRC": (0x88, 4), "REG_CRC_REF": (0x8C, 4), "REG_CRC_PASSES": (0x90, 1),
                  "TAB_CRC_PASSES": (0x91, 1), "TAB_CRC": (0x94, 4), "TAB_CRC_REF": (0x98, 4)}
CLEAR_AT_END = ("CNT_SEU_REG", "CNT_SEU_SHADOW", "CNT_SHADOW_ERR", "CNT_REG_CRC_ERR", "CNT_TAB_CRC_ERR", "CRC_STATUS")
PASS_NAMES = {"90": "REG_CRC_PASSES", "91": "TAB_CRC_PASSES"}


def single(pattern, text, name, failures):
    found = pattern.findall(text)
    if len(found) != 1:
        failures.append(f"{name} line found {len(found)} times, expected once")
        return None
    return [int(value) for value in found[0]]


def feature_values(line):
    """Fields of the read of every feature register, from its bytes printed highest first."""
    _start, address, data = line
    if int(address, 16) != FEATURE_FIRST or len(data) != 64:
        return None
    value = int(data, 16)
    return {name: value >> 8 * (field - FEATURE_FIRST) & (1 << 8 * nbytes) - 1
            for name, (field, nbytes) in FEATURE_FIELDS.items()}


def signature_figures(text, run, failures):
    """Final feature registers, and each pass count read, within its range or by its advance."""
    reads = [feature_values(line) for line in FEATURE.findall(text)]
    finals = [values for values in reads if values]
    if not finals:
        failures.append("the feature's registers never read whole")
    else:
        final = finals[-1]
        print(f"loss {run}: final feature registers " + ", ".join(
            f"{name} {final[name]:#010x}" if FEATURE_FIELDS[name][1] == 4 else f"{name} {final[name]}"
            for name in FEATURE_FIELDS))
        for name in CLEAR_AT_END:
            if final[name]:
                failures.append(f"{name} reads {final[name]} at the end, expected 0")
        if final["CRC_CTRL"] != 3:
            failures.append(f"CRC_CTRL reads {final['CRC_CTRL']} at the end, expected both compares enabled")
        for name in ("REG_CRC", "TAB_CRC"):
            if final[name] != final[f"{name}_REF"]:
                failures.append(f"{name} reads {final[name]:#010x}, its reference {final[f'{name}_REF']:#010x}")
    ranges = PASS_RANGE.findall(text)
    advances = PASS_ADVANCE.findall(text)
    for address, name in PASS_NAMES.items():
        seen = [(int(value), int(low), int(high), bad) for bad, at, value, low, high in ranges if at == address]
        steps = [(int(value), int(first), int(second), int(low), int(high), bad)
                 for bad, at, first, second, value, low, high in advances if at == address]
        print(f"loss {run}: {name} read {len(seen)} times within the model's range, values "
              + " ".join(str(value) for value, *_rest in seen))
        for value, first, second, low, high, _bad in steps:
            print(f"loss {run}: {name} advanced by {value} from bunch {first} to bunch {second}, model {low} to "
                  f"{high}, modulo 256")
        if not seen or not steps:
            failures.append(f"{name} read {len(seen)} times within a range, {len(steps)} advances checked")
        if any(bad for *_rest, bad in seen) or any(bad for *_rest, bad in steps):
            failures.append(f"{name} off the model's range or advance")


def main():
    parser = argparse.ArgumentParser(description="Read the figures of one loss run from its log")
    parser.add_argument("log", type=Path)
    parser.add_argument("--run", choices=RUNS, required=True)
    parser.add_argument("--limit", type=float, default=0.001, help="largest share of accepts that may lose data")
    args = parser.parse_args()

    failures = []
    if not args.log.exists():
        print(f"FAIL: loss {args.run}: {args.log} not found")
        return 1
    text = args.log.read_text(errors="replace")
    if not re.search(r"^PASS: cont_top ", text, re.MULTILINE):
        failures.append("the testbench gave no PASS line")
    if re.search(r"^FAIL", text, re.MULTILINE):
        failures.append("the testbench gave a FAIL line")

    # Accepts and the trigger-primitive link
    frames = single(FRAMES, text, "frame count", failures)
    link = single(LINK, text, "link", failures)
    if frames:
        total, _words, lost = frames
        share = lost / total if total else 1.0
        print(f"loss {args.run}: accepts lost {lost} of {total} ({100 * share:.3f} %, limit below "
              f"{100 * args.limit:.1f} %)")
        if not total or share >= args.limit:
            failures.append("accepts lost not below the limit")
    if link:
        print(f"loss {args.run}: closures lost {link[0]}, mismatching link words {link[1]}")
        if link != [0, 0]:
            failures.append("closures lost or link words differ")

    # Stamps and the interpolator counters
    if args.run == "interp":
        interp = single(INTERP_FRAMES, text, "interpolator frame", failures)
        stamps = single(STAMPS, text, "stamp", failures)
        others = single(OTHERS, text, "channel words without a hit", failures)
        if interp and frames:
            print(f"loss {args.run}: {interp[0]} of {frames[0]} frames with the interpolator, "
                  f"{interp[1]} not compared")
            if interp[0] != frames[0] or interp[1] != frames[2]:
                failures.append("not every frame was sent with the interpolator and compared")
        if stamps:
            words, stamped, empty, differing = stamps
            print(f"loss {args.run}: {words} hit channel words, {stamped} with a stamp, {empty} at 0x800, "
                  f"{differing} differing from the model by more than one unit")
            if not words or stamped != words or empty or differing:
                failures.append("a hit channel word without its stamp, or a stamp off the model")
        if others:
            print(f"loss {args.run}: {others[0]} channel words without a hit, {others[1]} at 0x800")
            if others[0] != others[1]:
                failures.append("a channel word without a hit does not read 0x800")
        counters = {address: values for address, *values in COUNTER.findall(text) if address in FINE_COUNTERS}
        for address, name in FINE_COUNTERS.items():
            if address not in counters:
                failures.append(f"{name} never read")
                continue
            seen, low, high = (int(value) for value in counters[address])
            print(f"loss {args.run}: {name} reads {seen} at the end (model {low} to {high})")

    # Gain picks and the frames compared whole
    if args.run == "auto":
        differing = len(DIFFERING.findall(text))
        if frames:
            total, words, lost = frames
            print(f"loss {args.run}: {total - lost} frames not lost compared with the model ({words} words received), "
                  f"{differing} of them differing")
            if differing:
                print(f"loss {args.run}: at least {differing} words differing from the model, since each frame is "
                      f"reported at its first differing word")
            else:
                print(f"loss {args.run}: 0 words differing from the model")
        if differing:
            failures.append("frames differ from the model")
        picks = [values for address, *values in COUNTER.findall(text) if address == GAIN_LOW_COUNTER]
        if len(picks) != 1:
            failures.append(f"CNT_GAIN_LOW read {len(picks)} times, expected once")
        else:
            seen, low, high = (int(value) for value in picks[0])
            print(f"loss {args.run}: CNT_GAIN_LOW reads {seen} channels picked low (model {low} to {high})")
            if not low <= seen <= high:
                failures.append("CNT_GAIN_LOW outside the model's bounds")
            if not seen:
                failures.append("no channel picked low")

    # Signature compares
    if args.run == "checks":
        signature_figures(text, args.run, failures)

    for failure in failures:
        print(f"FAIL: loss {args.run}: {failure}")
    if failures:
        return 1
    print(f"PASS: loss {args.run}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
