#!/usr/bin/env python3
"""RTL coverage summary."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from units import list_files, read_simulator_only, read_tests

EXCLUSIONS = Path("dv/coverage_exclusions.txt")
COVER_PLAN = Path("dv/cover_points.txt")
UNITS_DIR = Path("dv/units")
RTL = "rtl/"

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"^\s*cover ([^:\n]+): (\d+)\s*$", re.MULTILINE)
EXTRA = re.compile(r"^(.*?)\s+\+(\d+)$")


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(2)


def read_points(dat):
    """Sum the counts of each RTL point over every instance."""
    points = defaultdict(int)
    lines = {}
    for raw in dat.read_text().splitlines():
        match = POINT.match(raw)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if not fields["f"].startswith(RTL):
            continue
        key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
        points[key] += int(match.group(2))
        lines[key] = span(fields.get("S", fields["l"]))
    return points, lines


def span(text):
    numbers = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def squeeze(text):
    return " ".join(text.split())


def matching(text, anchor, first=0):
    return [number for number in range(first, len(text)) if anchor in text[number]]


def find_anchor(name, anchor):
    """Lines (1-based) that an anchor names: TEXT, LABEL >> TEXT, either with +N."""
    text = [squeeze(line) for line in Path(name).read_text().splitlines()]
    extra = 0
    match = EXTRA.match(anchor)
    if match:
        anchor, extra = match.group(1), int(match.group(2))
    label, _, target = anchor.rpartition(">>")
    label, target = squeeze(label), squeeze(target)
    start = 0
    if label:
        found = matching(text, label)
        if len(found) != 1:
            return None, f"label '{label}' matches {len(found)} lines of {name}"
        start = found[0] + 1
        found = matching(text, target, start)[:1]
    else:
        found = matching(text, target)
    if len(found) != 1:
        return None, f"'{target}' matches {len(found)} lines of {name}{' after the label' if label else ''}"
    first = found[0] + 1
    if first + extra > len(text):
        return None, f"'{anchor} +{extra}' runs past the end of {name}"
    return (first, first + extra), ""


def read_exclusions():
    """Ranges left out of the figures: the assertion blocks, then the listed ones."""
    ranges = defaultdict(list)
    listed = []
    for path in sorted(Path(RTL).rglob("*.sv")):
        start = None
        depth = 0
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            word = raw.strip().split()[0] if raw.strip() else ""
            if start is None and word == "`ifndef" and raw.split()[1] == "SYNTHESIS":
                start, depth = number, 1
            elif start is not None and word in ("`ifdef", "`ifndef"):
                depth += 1
            elif start is not None and word == "`endif":
                depth -= 1
                if depth == 0:
                    ranges[str(path)].append((start, number))
                    start = None
    if not EXCLUSIONS.is_file():
        fail(f"{EXCLUSIONS} not found")
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in re.split(r"\s+\|(?:\s+|$)", line, maxsplit=2)]
        where = f"{EXCLUSIONS}:{number}"
        if len(fields) < 2 or not fields[0] or not fields[1]:
            fail(f"{where}: expected '<file> | <anchor> | <reason>'")
        name, anchor, reason = (fields + [""])[:3]
        if not re.search(r"[A-Za-z]", reason):
            fail(f"{where}: the exclusion of '{anchor}' has no reason")
        if not name.startswith(RTL) or not Path(name).is_file():
            fail(f"{where}: {name} is not an RTL file")
        span_, problem = find_anchor(name, anchor)
        if span_ is None:
            fail(f"{where}: {problem}")
        ranges[name].append(span_)
        listed.append((where, name, span_, anchor))
    return ranges, listed


def check_exclusions(points, lines, listed):
    """Every listed range must hold a point that no run reached."""
    problems = []
    for where, name, (first, last), anchor in listed:
        inside = [count for key, count in points.items()
                  if key[0] == name and any(first <= number <= last for number in lines[key] | {key[1]})]
        if not inside:
            problems.append(f"{where}: '{anchor}' holds no coverage point")
        elif all(count > 0 for count in inside):
            problems.append(f"{where}: '{anchor}' is reached by the runs, so it is no longer excluded")
    return problems


def read_plan():
    """Cover points that the test plan requires, as (unit, name)."""
    if not COVER_PLAN.is_file():
        fail(f"{COVER_PLAN} not found")
    plan = []
    for number, raw in enumerate(COVER_PLAN.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        unit, _, name = line.partition(" ")
        if not name.strip() or not (UNITS_DIR / unit).is_dir():
            fail(f"{COVER_PLAN}:{number}: expected '<unit> <cover point>' with a unit of {UNITS_DIR}")
        plan.append((unit, name.strip()))
    return plan


def figures(points, lines, excluded):
    """Per-file line and branch counts, and the uncovered lines of each file."""
    def kept(name, number):
        return not any(first <= number <= last for first, last in excluded.get(name, ()))

    files = defaultdict(lambda: {"lines": {}, "branches": [0, 0], "missed": set()})
    for key, count in points.items():
        name, number, _, kind, comment = key
        if not kept(name, number):
            continue
        entry = files[name]
        for line in lines[key]:
            if kept(name, line):
                entry["lines"][line] = entry["lines"].get(line, False) or count > 0
        if kind == "branch" or comment != "block":
            entry["branches"][0] += count > 0
            entry["branches"][1] += 1
            if count == 0:
                entry["missed"].update(line for line in lines[key] if kept(name, line))
    for entry in files.values():
        entry["missed"].update(line for line, hit in entry["lines"].items() if not hit)
    return files


def totals(files):
    line_hit = sum(sum(entry["lines"].values()) for entry in files.values())
    line_all = sum(len(entry["lines"]) for entry in files.values())
    branch_hit = sum(entry["branches"][0] for entry in files.values())
    branch_all = sum(entry["branches"][1] for entry in files.values())
    return line_hit, line_all, branch_hit, branch_all


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


def row(name, figures_):
    line_hit, line_all, branch_hit, branch_all = figures_
    return (f"{name:<34} {line_hit:>6}/{line_all:<6} {percent(line_hit, line_all):6.1f} %"
            f"  {branch_hit:>6}/{branch_all:<6} {percent(branch_hit, branch_all):6.1f} %")


def ranges_of(numbers):
    found = []
    for number in sorted(numbers):
        if found and number == found[-1][1] + 1:
            found[-1][1] = number
        else:
            found.append([number, number])
    return [f"{first}-{last}" if last > first else str(first) for first, last in found]


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        fail(f"{' '.join(command[:2])} failed")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--simulator-only", help="list of runs left out of the coverage runs")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    build = Path(args.build_dir)
    tool = args.verilator_coverage
    excluded, listed = read_exclusions()
    plan = read_plan()
    left_out = read_simulator_only(args.simulator_only)
    print(f"coverage: {len(listed)} exclusions and {len(plan)} planned cover points read", flush=True)

    # Runs left to the simulator must lose nothing: with any of them listed,
    # every line and branch outside the exclusions has to be reached
    if left_out:
        print(f"coverage: {len(left_out)} runs left to the simulator alone ({args.simulator_only}), "
              "so every line and branch must be reached", flush=True)

    # Merge each unit's runs, then every unit
    print(f"coverage: merging the runs of {len(args.units)} units", flush=True)
    missing = []
    unit_rows = []
    from_reset = []
    for unit in args.units:
        work = build / unit / "verilator"
        if not (UNITS_DIR / unit / "tests.txt").is_file():
            missing.append(str(UNITS_DIR / unit / "tests.txt"))
            continue
        tests = [test for test in read_tests(unit) if f"{unit}/{test['name']}" not in left_out]
        dats = [work / f"{test['name']}.dat" for test in tests]
        missing += [str(dat) for dat in dats if not dat.is_file()]
        present = [str(dat) for dat in dats if dat.is_file()]
        if not present:
            continue
        run([tool, "--write", str(work / "merged.dat")] + present)
        unit_rows.append(row(unit, totals(figures(*read_points(work / "merged.dat"), excluded))))

        # Merge the runs that start from reset apart, for the exclusion check
        reset_dats = [str(work / f"{test['name']}.dat") for test in tests
                      if not any(word.startswith("+random_state=") for word in test["plusargs"])]
        reset_dats = [dat for dat in reset_dats if dat in present]
        if len(reset_dats) == len(present):
            from_reset.append(str(work / "merged.dat"))
        elif reset_dats:
            run([tool, "--write", str(work / "merged_reset.dat")] + reset_dats)
            from_reset.append(str(work / "merged_reset.dat"))
    merged = build / "merged.dat"
    run([tool, "--write", str(merged)] + [str(build / unit / "verilator" / "merged.dat") for unit in args.units
                                          if (build / unit / "verilator" / "merged.dat").is_file()])
    merged_reset = build / "merged_reset.dat"
    run([tool, "--write", str(merged_reset)] + from_reset)

    # Annotate the RTL alone
    rtl_dat = build / "rtl.dat"
    rtl_dat.write_text("".join(line + "\n" for line in merged.read_text().splitlines()
                               if not line.startswith("C ") or f"\x01f\x02{RTL}" in line))
    run([tool, "--annotate", str(build / "annotated"), "--annotate-all", str(rtl_dat)])

    # Every RTL module needs a unit that builds it
    points, lines = read_points(merged)
    files = figures(points, lines, excluded)
    built = set()
    for unit in args.units:
        built |= list_files(UNITS_DIR / unit / "files.f")
    for path in sorted(Path(RTL).rglob("*.sv")):
        if re.search(r"^\s*module\b", path.read_text(), re.MULTILINE) and str(path) not in built:
            missing.append(f"{path} (in no unit's file list)")

    # Sum the testbenches' cover points over each unit's runs
    covers = {}
    for unit in args.units:
        for log in sorted((build / unit / "verilator").glob("*.log")):
            for match in COVER.finditer(log.read_text(errors="replace")):
                key = (unit, match.group(1).strip())
                covers[key] = covers.get(key, 0) + int(match.group(2))
    never = [f"{unit}: {name}" for (unit, name), count in covers.items() if count == 0]
    never += [f"{unit}: {name} (not printed by any run)" for unit, name in plan if (unit, name) not in covers]
    unplanned = sorted(f"{unit}: {name}" for unit, name in covers if (unit, name) not in plan)

    # Summary by unit and by file
    total = totals(files)
    header = f"{'':<34} {'lines':>13} {'':>8}  {'branches':>13}"
    out = [header, "-" * len(row("", total))]
    out += unit_rows
    out += ["-" * len(row("", total)), header]
    for name in sorted(files):
        out.append(row(name, totals({name: files[name]})))
    out += ["-" * len(row("", total)), row("total", total), ""]
    reached = sum(1 for unit, name in plan if covers.get((unit, name), 0) > 0)
    out.append(f"Cover points of the test plan: {reached} of {len(plan)} reached")
    out += [f"  never reached  {item}" for item in never]
    out += [f"  not in the plan  {item}" for item in unplanned]
    out += ["", "Uncovered lines"]
    for name in sorted(files):
        if files[name]["missed"]:
            out.append(f"{name}: {', '.join(ranges_of(files[name]['missed']))}")
    (build / "summary.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out[:out.index("Uncovered lines") - 1]))
    cover_lines = [f"{unit:<14} {count:>9}  {name}" for (unit, name), count in sorted(covers.items())]
    (build / "cover_points.txt").write_text("\n".join(cover_lines) + "\n")
    print(f"details in {build / 'summary.txt'} and {build / 'annotated'}")

    for item in missing:
        print(f"  MISSING  {item}")
    # Judge the exclusions on the runs that start from reset alone, because a
    # random start state passes through arms that reset never leads to
    stale = check_exclusions(*read_points(merged_reset), listed)
    for item in stale:
        print(f"  EXCLUSION  {item}")
    line_hit, line_all, branch_hit, branch_all = total
    line_pct, branch_pct = percent(line_hit, line_all), percent(branch_hit, branch_all)
    ok = not missing and not never and not stale and line_pct >= args.minimum and branch_pct >= args.minimum
    if left_out and (line_hit < line_all or branch_hit < branch_all):
        print(f"  UNREACHED  {line_all - line_hit} lines and {branch_all - branch_hit} branches, which the runs "
              f"left to the simulator may have reached (see {build / 'summary.txt'})")
        ok = False
    print(f"{'PASS' if ok else 'FAIL'}: coverage lines {line_pct:.1f} %, branches {branch_pct:.1f} % "
          f"(at least {args.minimum:g} % each)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
