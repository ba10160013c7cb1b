#!/usr/bin/env python3
"""Triplicated registers in a synthesized netlist."""

import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

COPY_MODULE = "gr_cell_tmr"
COPY_SUFFIX = re.compile(r"^(?P<register>.+)\.g_copy\[(?P<copy>\d+)\]\.u_copy$")
COPIES = {"0", "1", "2"}
FLOP_CELL = re.compile(r"DFF")

MODULE = re.compile(r"^module\s+(\S+)\s*\((.*?)^endmodule", re.M | re.S)
OUTPUT_WIDTH = re.compile(r"^\s*output\s+(?:\[(\d+):(\d+)\]\s+)?o_q\s*;", re.M)
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_]\S*)\s*\((.*?)\);", re.M | re.S)
CONNECTION = re.compile(r"\.(\w+)\s*\(([^()]*)\)")
ASSIGN = re.compile(r"^\s*assign\s+[^=]+=(.*?);", re.M | re.S)


def fail(message):
    print(f"FAIL: tmr-check: {message}")
    sys.exit(1)


def nets(expression):
    return [net for net in re.split(r"[{},\s]+", expression) if net]


def main():
    if len(sys.argv) != 2:
        print("usage: tmr_check.py NETLIST", file=sys.stderr)
        sys.exit(2)
    netlist = Path(sys.argv[1])
    if not netlist.is_file():
        fail(f"{netlist} not found (run make synth first)")

    # Read every module with its instances
    text = netlist.read_text()
    modules = {}
    for match in MODULE.finditer(text):
        body = match.group(2)
        instances = []
        for instance in INSTANCE.finditer(body):
            cell, name, pins = instance.groups()
            if cell in ("input", "output", "wire", "assign", "module"):
                continue
            instances.append((cell, name.lstrip("\\"), dict(CONNECTION.findall(pins))))
        modules[match.group(1)] = (body, instances)
    print(f"read {len(modules)} modules from {netlist}")

    # Count the flops and output bits of each copy module
    copy_modules = {}
    for name, (body, instances) in modules.items():
        if name.startswith(COPY_MODULE):
            width = OUTPUT_WIDTH.search(body)
            if not width:
                fail(f"module {name} has no output o_q")
            bits = abs(int(width.group(1)) - int(width.group(2))) + 1 if width.group(1) else 1
            flops = sum(1 for cell, _, _ in instances if FLOP_CELL.search(cell))
            copy_modules[name] = (bits, flops)

    # Group the copies by register and check that each output bit is read
    errors = []
    registers = defaultdict(dict)
    for parent, (body, instances) in modules.items():
        readers = Counter()
        for _, _, pins in instances:
            for expression in pins.values():
                readers.update(nets(expression))
        for expression in ASSIGN.findall(body):
            readers.update(nets(expression))
        for cell, name, pins in instances:
            if cell not in copy_modules:
                continue
            match = COPY_SUFFIX.match(name)
            if not match:
                errors.append(f"{name}: copy outside a triplicated register")
                continue
            bits, flops = copy_modules[cell]
            registers[match["register"]][match["copy"]] = (bits, flops, nets(pins.get("o_q", "")))
            if flops != bits:
                errors.append(f"{name}: {flops} flops for {bits} bits")
            unread = [net for net in nets(pins.get("o_q", "")) if readers[net] < 2]
            if unread:
                errors.append(f"{name}: {len(unread)} output bits read by no voter")

    # Check three distinct copies of equal width per register
    protected = 0
    for register, copies in sorted(registers.items()):
        if set(copies) != COPIES:
            errors.append(f"{register}: copies {sorted(copies)} instead of three")
            continue
        widths = {bits for bits, _, _ in copies.values()}
        outputs = [net for _, _, outs in copies.values() for net in outs]
        if len(widths) != 1:
            errors.append(f"{register}: copies of widths {sorted(widths)}")
        elif len(set(outputs)) != len(outputs):
            errors.append(f"{register}: copies share output nets")
        else:
            protected += widths.pop()
        print(f"  {register}: {copies['0'][0]} bits, flops "
              f"{'/'.join(str(copies[copy][1]) for copy in sorted(COPIES))}")

    if not registers:
        errors.append(f"no instance of {COPY_MODULE} (hierarchy flattened or copies merged)")
    for error in errors:
        print(f"  error: {error}")
    if errors:
        fail(f"{len(errors)} errors")
    print(f"PASS: tmr-check: {len(registers)} triplicated registers, "
          f"{protected} bits, {3 * protected} flops")


if __name__ == "__main__":
    main()
