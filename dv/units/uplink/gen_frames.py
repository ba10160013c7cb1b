#!/usr/bin/env python3
"""Write the uplink test frames with their CRCs from zlib.

The output is a $readmemh file of 32-bit words. It starts with the frame
count. Each frame then gives N (words from header 0 through the end-of-event
word), the CRC of the complete frame, the N words, and N - 2 CRCs of the same
frame cut after k = 2 .. N - 1 words: those k words, FILL_WORD up to word
N - 1, and a truncated end-of-event word with hit count 0 and the event
number bits of header 0.
"""

import argparse
import random
import zlib
from pathlib import Path

IDLE_WORD = 0xBCBCBCBC
FILL_WORD = 0xF1F1F1F1
CHANNELS = 64

# Flag bits inside the 11-bit field of header 1
FLAG_DATA_LOST = 0
FLAG_TRUNCATED = 2
FLAG_CONV_TIMEOUT = 4
FLAG_CONV_STUCK = 5
FLAG_PED_STALE = 8
FLAG_RESERVED = 10


def crc32(words):
    return zlib.crc32(b"".join(word.to_bytes(4, "big") for word in words)) & 0xFFFFFFFF


def eoe_word(hits, truncated, conv_error, data_lost, evnum):
    return (0xE << 28) | (hits << 19) | (truncated << 18) | (conv_error << 17) | \
        (data_lost << 16) | (evnum & 0xFFFF)


def make_frame(rng, evnum, size):
    """Build one frame as the event builder writes it, without its CRC."""
    res = rng.randrange(5)
    bcid = rng.getrandbits(12)
    flags = 0
    for bit in range(FLAG_RESERVED):
        if rng.random() < 0.08:
            flags |= 1 << bit

    # Pick the columns and their kept channels
    if size == "empty":
        kept_counts = []
    elif size == "large":
        kept_counts = [CHANNELS] * 4
    else:
        kept_counts = [rng.choice([0, 1, 2, 3, 5, 8, 13, rng.randrange(CHANNELS + 1)])
                       for _ in range(rng.choice([1, 1, 2, 2, 3, 4]))]

    payload = []
    hits = 0
    for kept in kept_counts:
        column = rng.randrange(32)
        offset = rng.randrange(4)
        payload.append((0xC << 28) | (column << 16) | (offset << 8) | kept)
        for channel in sorted(rng.sample(range(CHANNELS), kept)):
            hit = rng.getrandbits(1)
            hits += hit
            word = (channel << 26) | (hit << 25) | (rng.getrandbits(25) & 0x1FFFFFF)
            if word in (FILL_WORD, IDLE_WORD):
                word ^= 1
            payload.append(word)

    wcount = len(payload) + 4
    header0 = (0xA << 28) | (res << 24) | (evnum & 0xFFFFFF)
    header1 = (bcid << 20) | (flags << 9) | wcount
    conv_error = int(bool(flags & ((1 << FLAG_CONV_TIMEOUT) | (1 << FLAG_CONV_STUCK))))
    eoe = eoe_word(hits, (flags >> FLAG_TRUNCATED) & 1, conv_error, flags & 1, evnum)
    return [header0, header1] + payload + [eoe]


def cut_crcs(words):
    """CRCs of the frame cut after k = 2 .. N - 1 words."""
    count = len(words)
    closing = eoe_word(0, 1, 0, 0, words[0] & 0xFFFFFF)
    values = []
    for kept in range(2, count):
        sent = words[:kept] + [FILL_WORD] * (count - 1 - kept) + [closing]
        values.append(crc32(sent))
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--frames", type=int, default=400)
    parser.add_argument("--seed", type=int, default=20260101)
    parser.add_argument("--out", type=Path, default=Path("dv/tests/cases/uplink_frames.hex"))
    args = parser.parse_args()

    rng = random.Random(args.seed)
    evnum = rng.getrandbits(24)
    lines = ["// Uplink frames and zlib CRCs, written by dv/units/uplink/gen_frames.py",
             f"// seed {args.seed}, {args.frames} frames",
             f"{args.frames:08x}"]
    total = 0
    for index in range(args.frames):
        # Mix the sizes and skip event numbers now and then
        if index % 50 == 7:
            size = "large"
        elif rng.random() < 0.15:
            size = "empty"
        else:
            size = "normal"
        if rng.random() < 0.05:
            evnum = (evnum + rng.randrange(1, 6)) & 0xFFFFFF
        words = make_frame(rng, evnum, size)
        evnum = (evnum + 1) & 0xFFFFFF

        lines.append(f"// frame {index}")
        lines.append(f"{len(words):08x} {crc32(words):08x}")
        lines.extend(f"{word:08x}" for word in words)
        lines.extend(f"{value:08x}" for value in cut_crcs(words))
        total += len(words) + 1

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print(f"wrote {args.out}: {args.frames} frames, {total} frame words")


if __name__ == "__main__":
    main()
