#!/usr/bin/env python3
"""Mutant draw and run."""

import argparse
import hashlib
import math
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from slots import Schedule, Slots  # noqa: E402

TABLE = Path("dv/mutants/mutants.tsv")
EQY_JOBS = Path("dv/mutants/eqy")
WORK = Path(os.environ.get("BUILD", "build")) / "mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]

# Share of the mutants per unit, and how many of them come from control logic:
# the first 30, eight more for the units that hold the train build's logic,
# nine for the trigger-primitive units, fourteen for the fine time stamps
# (gr_fine, and the lines the fine time stamps added to five other units,
# drawn with --since), eleven for the lines that automatic gain selection
# added to four units, and fifteen for the lines that the readback signatures
# added to gr_cfg, gr_ped, gr_tp and gr_xdom and for gr_tabcrc (both drawn
# with --since), and three for the end of a cut map in the map reader
SHARES = {
    "gr_xdom": (3 + 1 + 2, 2 + 0 + 1),
    "gr_fcmd": (2 + 2, 1 + 1),
    "gr_trig": (2, 0),
    "gr_colmgr": (4 + 1 + 1, 2 + 1 + 0),
    "gr_l1m": (4 + 1, 2 + 1),
    "gr_wilk": (3 + 2 + 6, 2 + 1 + 4),
    "gr_ped": (3 + 2 + 2, 1 + 0 + 0),
    "gr_evb": (3 + 2 + 1 + 1 + 3, 2 + 1 + 0 + 0 + 1),
    "gr_uplink": (2, 1),
    "gr_cfg": (3 + 2 + 2 + 6, 2 + 0 + 1 + 3),
    "gr_dchain": (1 + 2, 0 + 2),
    "gr_tp": (6 + 1, 3 + 0),
    "gr_tplink": (3, 2),
    "gr_fine": (7, 4),
    "gr_tabcrc": (4, 2),
}

MAX_WAIVED = 2
KILL_STATES = {"killed"}
ACCEPTED_SURVIVORS = ("equivalent", "waived")

HEADER = """\
# Mutant table
#
# Every row is a deliberate one-line fault, put into a copy of the RTL to test
# the tests. None of them is a fault of the design. scripts/mutants.py draws the
# rows and only appends to this file. A row is removed only when its mutant does
# not build or its line is gone. A survivor proved equivalent has the status
# "equivalent: <how>" and a waived one "waived: <reason>" (two at most). An id
# ending in c marks a line of control logic, d any other logic.
"""

DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|"
    r"parameter|localparam|typedef|import|export|package|endpackage|module|endmodule|"
    r"function|endfunction|task|endtask|generate|endgenerate|interface|endinterface|"
    r"struct|enum|default\s*:?\s*$|end\b|begin\b|endcase|`)")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|"
                       r"\$past|\$rose|\$fell|\$stable|\$error|\$fatal|\$display)\b")
CONTROL_WORD = re.compile(r"\b(if|case|unique|priority)\b|state")
ENUM_MEMBER = re.compile(r"^[A-Z][A-Z0-9_]*\s*=\s*[^;]*$")
COMPARISON = re.compile(r"==|!=|>=|(?<![<])<(?![<=])|(?<![-=>|])>(?![>=])")


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(2)


def unit_name(name):
    return name if name.startswith("gr_") else f"gr_{name}"


def test_folder(unit):
    """The dv/units folder that holds the unit's own tests."""
    for folder in (unit, unit[3:]):
        if (Path("dv/units") / folder / "tests.txt").is_file():
            return folder
    return None


def unit_files(unit):
    if unit == "gr_xdom":
        files = sorted(Path("rtl/xdom").glob("*.sv"))
    else:
        files = sorted(path for path in Path("rtl").rglob(f"{unit}*.sv")
                       if path.parts[1] != "xdom" and re.match(rf"{unit}(_\w+)?\.sv$", path.name))
    return files


def added_lines(base, files):
    """Line numbers per file that a diff against the base commit adds."""
    added = {}
    for path in files:
        result = subprocess.run(["git", "diff", "-U0", base, "--", str(path)], capture_output=True,
                                text=True)
        if result.returncode != 0:
            fail(f"git diff against {base} failed: {result.stderr.strip()}")
        numbers = set()
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
            start = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            numbers.update(range(start, start + count))
        added[str(path)] = numbers
    return added


def unit_pool(files, since):
    """Candidate lines of the files, only those added since the base if one is given."""
    pool = []
    for path in files:
        for number, text, control in candidates(path):
            pool.append((str(path), number, text, control))
    if since:
        added = added_lines(since, files)
        pool = [entry for entry in pool if entry[1] in added[entry[0]]]
    return pool


# Fault operators, in a fixed order. Each takes the code part of a line and
# returns the mutated code, or None where it does not apply.

def replace_at(code, pattern, new, salt):
    matches = list(re.finditer(pattern, code))
    if not matches:
        return None
    match = matches[pick(salt, len(matches))]
    return code[:match.start()] + new + code[match.end():]


def outside_brackets(code, position):
    depth = 0
    for char in code[:position]:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
    return depth == 0


def invert_condition(code, salt):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                condition = code[match.end():index]
                return code[:match.end()] + "!(" + condition + ")" + code[index:]
    return None


def constant_plus_one(code, salt):
    candidates = []
    for match in re.finditer(r"\b(\d+)'([dhDH])([0-9a-fA-F_]+)\b", code):
        width = int(match.group(1))
        base = 10 if match.group(2) in "dD" else 16
        value = (int(match.group(3).replace("_", ""), base) + 1) % (1 << width)
        text = f"{width}'{match.group(2)}{value if base == 10 else format(value, 'X')}"
        candidates.append((match.start(), match.end(), text))
    for match in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.])", code):
        if outside_brackets(code, match.start()):
            candidates.append((match.start(), match.end(), str(int(match.group(1)) + 1)))
    if not candidates:
        return None
    start, end, text = candidates[pick(salt, len(candidates))]
    return code[:start] + text + code[end:]


def drop_not(code, salt):
    return replace_at(code, r"~(?![&|^])|!(?!=)", "", salt)


def swap_bit(code, salt):
    matches = list(re.finditer(r"1'b[01]|(?<![\w'])'[01]\b", code))
    if not matches:
        return None
    match = matches[pick(salt, len(matches))]
    text = match.group(0)
    swapped = text[:-1] + ("1" if text[-1] == "0" else "0")
    return code[:match.start()] + swapped + code[match.end():]


OPERATORS = [
    ("eq-to-ne", lambda code, salt: replace_at(code, r"(?<![=!<>])==(?!=)", "!=", salt)),
    ("ne-to-eq", lambda code, salt: replace_at(code, r"!=(?!=)", "==", salt)),
    ("lt-to-le", lambda code, salt: replace_at(code, r"(?<![<])<(?![<=])", "<=", salt)),
    ("gt-to-ge", lambda code, salt: replace_at(code, r"(?<![-=>|])>(?![>=])", ">=", salt)),
    ("ge-to-gt", lambda code, salt: replace_at(code, r"(?<![>])>=", ">", salt)),
    ("add-to-sub", lambda code, salt: replace_at(code, r"(?<![+])\+(?![+:=])", "-", salt)),
    ("sub-to-add", lambda code, salt: replace_at(code, r"(?<![-])-(?![-:>=]|\s*1\s*:)", "+", salt)),
    ("and-to-or", lambda code, salt: replace_at(code, r"(?<![&])&(?![&=])", "|", salt)),
    ("or-to-and", lambda code, salt: replace_at(code, r"(?<![|])\|(?![|=\-])", "&", salt)),
    ("land-to-lor", lambda code, salt: replace_at(code, r"&&", "||", salt)),
    ("lor-to-land", lambda code, salt: replace_at(code, r"\|\|", "&&", salt)),
    ("invert-condition", invert_condition),
    ("constant-plus-one", constant_plus_one),
    ("drop-not", drop_not),
    ("swap-bit", swap_bit),
]


def pick(salt, count):
    digest = hashlib.sha256(salt.encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


def split_comment(line):
    index = line.find("//")
    if index < 0:
        return line, ""
    return line[:index], line[index:]


def candidates(path):
    """Yield (line number, text, is_control) for each line a fault can go on."""
    lines = path.read_text().splitlines()
    conditional = []
    in_block_comment = False
    in_header = False
    always_depth = None
    always_opened = False
    for number, raw in enumerate(lines, 1):
        code, _ = split_comment(raw)
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in code:
            before, _, after = code.partition("/*")
            if "*/" in after:
                code = before + after.split("*/", 1)[1]
            else:
                code = before
                in_block_comment = True
        stripped = code.strip()

        # Track conditional compilation: assertions sit behind `ifndef SYNTHESIS
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                conditional.append(kind == "ifndef" and name == "SYNTHESIS"
                                   or name in ("FORMAL", "SIMULATION", "VERILATOR"))
            elif kind in ("else", "elsif") and conditional:
                conditional[-1] = False
            elif kind == "endif" and conditional:
                conditional.pop()
            continue
        if any(conditional):
            continue

        # Skip the module header
        if re.match(r"(module|interface)\b", stripped):
            in_header = not stripped.endswith(";")
            continue
        if in_header:
            if re.search(r"\)\s*;\s*$", stripped):
                in_header = False
            continue

        # Track always blocks
        in_always = always_depth is not None
        if re.search(r"\balways(_ff|_comb|_latch)?\b", stripped):
            always_depth = 0
            always_opened = False
            in_always = True
        if always_depth is not None:
            begins = len(re.findall(r"\bbegin\b", stripped))
            ends = len(re.findall(r"\bend\b", stripped))
            always_depth += begins - ends
            always_opened = always_opened or begins > 0
            if (always_opened and always_depth <= 0) or (not always_opened and stripped.endswith(";")):
                always_depth = None

        if not stripped or DECLARATION.match(stripped) or ASSERTION.search(stripped):
            continue
        if re.match(r"(always(_ff|_comb|_latch)?|for|while|assert)\b", stripped) and stripped.endswith("begin"):
            continue
        if "\t" in raw or re.match(r"if\s*\(\s*!\s*\w*rst\w*\s*\)", stripped):
            continue
        if not any(operator(code, "probe") is not None for _, operator in OPERATORS):
            continue
        control = in_always and bool(CONTROL_WORD.search(stripped) or COMPARISON.search(stripped))
        yield number, raw.strip(), control


def mutate(file, text, salt):
    """Pick an operator that changes the line and return (name, new text)."""
    code, comment = split_comment(text)
    applicable = []
    for name, operator in OPERATORS:
        new = operator(code, salt + name)
        if new is not None and new != code:
            applicable.append((name, new))
    if not applicable:
        return None
    name, new = applicable[pick(f"{file}:{text}", len(applicable))]
    return name, (new.rstrip() + (" " + comment if comment else "")).strip()


# Table

def read_table():
    if not TABLE.is_file():
        fail(f"{TABLE} not found")
    rows = []
    for raw in TABLE.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            fail(f"{TABLE}: malformed row: {raw}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    text = HEADER + "\t".join(COLUMNS) + "\n"
    text += "".join("\t".join(row[column] for column in COLUMNS) + "\n" for row in rows)
    TABLE.write_text(text)


def random_source(unit):
    """A fixed stream of bytes for shuf, derived from the unit name."""
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"random-{unit}.bin"
    blocks = [hashlib.sha256(f"{unit}:{index}".encode()).digest() for index in range(8192)]
    path.write_bytes(b"".join(blocks))
    return path


def command_draw(args):
    unit = unit_name(args.unit)
    if unit not in SHARES:
        fail(f"unknown unit {unit}; units: {' '.join(SHARES)}")
    folder = test_folder(unit)
    if folder is None:
        fail(f"no dv/units folder with tests.txt for {unit}")
    files = unit_files(unit)
    if not files:
        fail(f"no RTL file found for {unit}")
    if not shutil.which("shuf"):
        fail("shuf not found on PATH")

    rows = read_table()
    share, control_share = SHARES[unit]
    mine = [row for row in rows if row["unit"] == unit]
    used = {(row["file"], row["old"]) for row in mine}
    # The kind of a row is kept in its id suffix: c for control, d for other logic
    need_control = control_share - sum(1 for row in mine if row["id"].endswith("c"))
    need_other = (share - control_share) - sum(1 for row in mine if row["id"].endswith("d"))
    if need_control <= 0 and need_other <= 0:
        print(f"{unit}: share of {share} already drawn")
        return 0

    # List the candidate lines and let shuf order them
    pool = unit_pool(files, args.since)
    if args.since:
        print(f"{unit}: lines added since {args.since} only")
    print(f"{unit}: {len(pool)} candidate lines in {len(files)} files, "
          f"{sum(1 for entry in pool if entry[3])} in control logic")
    listing = "".join(f"{index}\n" for index in range(len(pool)))
    order = subprocess.run(["shuf", f"--random-source={random_source(unit)}"], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()

    next_id = 1 + max([int(re.match(r"M(\d+)", row["id"]).group(1)) for row in rows] or [0])
    added = []
    for index in order:
        file, number, text, control = pool[int(index)]
        if (file, text) in used:
            continue

        # Pass over enum members: a changed encoding clashes or is equivalent.
        # They stay in the pool so that the order of earlier draws is kept.
        if ENUM_MEMBER.match(text):
            continue
        if control and need_control <= 0 or not control and need_other <= 0:
            continue
        fault = mutate(file, text, f"{unit}:{file}:{number}")
        if fault is None:
            continue
        operator, new = fault
        row = {
            "id": f"M{next_id:03d}{'c' if control else 'd'}",
            "unit": unit,
            "file": file,
            "line": str(number),
            "old": text,
            "new": new,
            "test": f"{folder}/*",
            "status": "new",
        }
        next_id += 1
        used.add((file, text))
        added.append(row)
        if control:
            need_control -= 1
        else:
            need_other -= 1
        print(f"  {row['id']}  {file}:{number}  {operator}")
        print(f"      - {text}")
        print(f"      + {new}")
        if need_control <= 0 and need_other <= 0:
            break

    if need_control > 0 or need_other > 0:
        fail(f"{unit}: not enough candidate lines ({need_control} control and {need_other} other still missing)")
    write_table(rows + added)
    print(f"{unit}: {len(added)} rows added to {TABLE}")
    return 0


# Run

def committed_rows():
    try:
        text = subprocess.run(["git", "show", f"HEAD:{TABLE}"], capture_output=True, text=True,
                              check=True).stdout
    except (subprocess.CalledProcessError, FileNotFoundError):
        return {}
    rows = {}
    for raw in text.splitlines():
        fields = raw.split("\t")
        if raw.startswith("#") or len(fields) != len(COLUMNS) or fields == COLUMNS:
            continue
        rows[fields[0]] = (fields[2], fields[4], fields[5])
    return rows


def tree_files():
    """Files a mutant run may read: those git tracks and the untracked ones it does not ignore."""
    try:
        listing = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                                 capture_output=True, check=True).stdout.decode()
        names = {name for name in listing.split("\0") if name}
    except (OSError, subprocess.CalledProcessError):
        names = {str(path) for path in Path(".").rglob("*") if not path.is_dir()}
    return sorted(name for name in names
                  if Path(name).parts[0] not in (".git", "build") and "__pycache__" not in Path(name).parts)


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)

    # Pass over a file that vanishes before it is copied, because other steps
    # running beside this one (the simulator's compiler among them) make and
    # remove temporary files in the working tree
    for name in tree_files():
        target = destination / name
        target.parent.mkdir(parents=True, exist_ok=True)
        try:
            shutil.copy2(name, target, follow_symlinks=False)
        except FileNotFoundError:
            continue


def locate(row, lines):
    """Index of the row's line, following it if it moved; None if it is gone."""
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def unit_results(copy, folder):
    results = copy / "build/test" / folder / "results.tsv"
    if not results.is_file():
        return []
    return [line.split("\t") for line in results.read_text().splitlines() if line]


def run_one(row, timeout, make):
    copy = WORK / row["id"]
    log = WORK / f"{row['id']}.log"
    source = Path(row["file"])
    if not source.is_file():
        return "line-gone", ""
    lines = source.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return "line-gone", ""

    # Apply the fault to a copy, never in place
    copy_tree(copy)
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + row["new"] + "\n"
    (copy / source).write_text("".join(lines))

    folder, _, run_name = row["test"].partition("/")
    command = [make, "-C", str(copy), "--no-print-directory", "test-unit", f"UNIT={folder}",
               "BUILD=build", "JOBS=1", f"SIM_TIMEOUT={timeout}"]
    if run_name and run_name != "*":
        command.append(f"RUNS={run_name}")
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout * 4 + 120)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", ""

    # A failed run kills the mutant; a build error or a timeout does not
    results = unit_results(copy, folder)
    failing = [result[0] for result in results if result[1] == "FAIL" and result[2] != "KNOWN-FAIL"]
    if failing:
        shutil.rmtree(copy, ignore_errors=True)
        return "killed", failing[0]
    if results and all(result[1] == "BUILD-ERROR" for result in results):
        return "no-build", ""
    if any(result[1] == "TIMEOUT" for result in results):
        return "timeout", ""
    if not results:
        return "no-build", ""
    shutil.rmtree(copy, ignore_errors=True)
    return "survived", ""


def baseline(folder, runs, make, name):
    """Run the unit's tests that the mutants use on the unchanged tree; they must pass."""
    print(f"baseline: {folder} ({', '.join(runs) if runs else 'every run'})", flush=True)
    start = time.monotonic()

    # Keep apart from make test and from the other units' mutant runs, which
    # may run at the same time and use the same test folder (a row can name a
    # run of another unit's testbench that holds its unit)
    command = [make, "--no-print-directory", "test-unit", f"UNIT={folder}",
               f"BUILD={WORK / 'baseline' / name}"]
    if runs:
        command.append(f"RUNS={','.join(runs)}")
    result = subprocess.run(command, capture_output=True, text=True)
    seconds = time.monotonic() - start
    if result.returncode != 0:
        print(result.stdout[-4000:], result.stderr[-2000:])
        fail(f"the tests of {folder} fail without a mutant; mutants cannot be judged")
    return seconds


def baseline_runs(rows):
    """Runs of each test folder that the rows name; none where a row runs the whole folder."""
    runs = {}
    for row in rows:
        folder, _, name = row["test"].partition("/")
        wanted = runs.setdefault(folder, set())
        if wanted is None or not name or name == "*":
            runs[folder] = None
        else:
            wanted.add(name)
    return {folder: sorted(names) if names else [] for folder, names in sorted(runs.items())}


def command_run(args):
    rows = read_table()
    units = [unit_name(args.unit)] if args.unit else sorted({row["unit"] for row in rows})
    selected = [row for row in rows if row["unit"] in units]
    if args.id:
        selected = [row for row in selected if row["id"] in args.id]
        units = sorted({row["unit"] for row in selected})
    if not selected:
        fail(f"no mutant drawn for {' '.join(units) or 'any unit'}")

    waived = [row for row in rows if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        fail(f"{len(waived)} rows are waived; at most {MAX_WAIVED} may be")
    for row in waived + [row for row in rows if row["status"].startswith("equivalent")]:
        if ":" not in row["status"] or not row["status"].split(":", 1)[1].strip():
            fail(f"{row['id']}: status '{row['status']}' gives no reason")

    # Only committed rows run
    if not args.uncommitted:
        committed = committed_rows()
        for row in selected:
            if committed.get(row["id"]) != (row["file"], row["old"], row["new"]):
                fail(f"{row['id']} is not committed in {TABLE}; commit the table before running")

    make = os.environ.get("MAKE", "make")
    WORK.mkdir(parents=True, exist_ok=True)
    slots = Slots(args.jobs)
    timeouts = {}
    for folder, runs in baseline_runs(selected).items():
        seconds = baseline(folder, runs, make, unit_name(args.unit) if args.unit else "all")
        timeouts[folder] = max(args.min_timeout, math.ceil(seconds * 5))

    print(f"running {len(selected)} mutants of {' '.join(units)}", flush=True)
    outcomes = {}

    def one(row):
        status, killer = run_one(row, timeouts[row["test"].split("/")[0]], make)
        outcomes[row["id"]] = (status, killer)
        print(f"  {status:<10} {row['id']}  {row['file']}:{row['line']}"
              f"{'  by ' + killer if killer else ''}", flush=True)

    # Each mutant runs in a slot of its own, those that run a whole unit first
    schedule = Schedule(slots, args.jobs)
    for row in selected:
        schedule.add(lambda row=row: one(row), rank=lambda row=row: (not row["test"].endswith("/*"),))
    schedule.run()

    # Summary
    print()
    print(f"{'id':<7} {'unit':<11} {'result':<10} {'test':<28} status in table")
    bad = 0
    killed = 0
    for row in selected:
        status, killer = outcomes[row["id"]]
        test = f"{row['test'].split('/')[0]}/{killer}" if killer else row["test"]
        accepted = row["status"].startswith(ACCEPTED_SURVIVORS)
        if status == "killed":
            killed += 1
        elif status in ("survived", "timeout") and not accepted:
            bad += 1
        print(f"{row['id']:<7} {row['unit']:<11} {status:<10} {test:<28} {row['status']}")
        if args.record:
            if status == "killed":
                row["test"] = test
            if not accepted or status == "killed":
                row["status"] = status
    if args.record:
        write_table(rows)
        print(f"results recorded in {TABLE}")
    # A row that cannot run is no pass: prune it and draw the unit again
    gone = [row["id"] for row in selected if outcomes[row["id"]][0] in ("no-build", "line-gone")]
    if gone:
        bad += len(gone)
        print(f"error: {' '.join(gone)} do not build or lost their line; remove them with 'prune' "
              "and draw again")
    print(f"{killed} passed, {bad} failed")
    print("PASS: mutants" if bad == 0 else "FAIL: mutants")
    return 1 if bad else 0


def command_prune(args):
    rows = read_table()
    keep = [row for row in rows if row["status"] not in ("no-build", "line-gone")]
    for row in rows:
        if row not in keep:
            print(f"removed {row['id']} ({row['status']})")
    write_table(keep)
    return 0


# Equivalence proofs

def apply_fault(row, tree):
    """Write the row's file with its fault into tree; False if the line is gone."""
    source = Path(row["file"])
    if not source.is_file():
        return False
    lines = source.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return False
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + row["new"] + "\n"
    (tree / source).write_text("".join(lines))
    return True


def command_prove(args):
    rows = {row["id"]: row for row in read_table()}
    jobs = sorted(EQY_JOBS.glob("*.eqy"))
    if not jobs:
        fail(f"no eqy job in {EQY_JOBS}")
    eqy = shutil.which("eqy")
    if not eqy:
        fail("eqy not found on PATH")

    # Every row settled by eqy needs its job
    failed = []
    for row in rows.values():
        claim = re.match(r"equivalent:\s*eqy\s+(\S+)", row["status"])
        if claim and not Path(claim.group(1)).is_file():
            print(f"  FAIL  {row['id']}: {claim.group(1)} not found", flush=True)
            failed.append(row["id"])

    # Prove each job on a gold and a faulty copy of the RTL. eqy gets no -j,
    # so that the make it starts takes its slots from the shared jobserver.
    slots = Slots(args.jobs)

    def prove(job):
        name = job.stem
        row = rows.get(name)
        if row is None:
            print(f"  FAIL  {name}: no such row in {TABLE}", flush=True)
            failed.append(name)
            return
        folder = WORK / "eqy" / name
        shutil.rmtree(folder, ignore_errors=True)
        for side in ("gold", "gate"):
            shutil.copytree("rtl", folder / side / "rtl")
        if not apply_fault(row, folder / "gate"):
            print(f"  FAIL  {name}: line {row['file']}:{row['line']} is gone", flush=True)
            failed.append(name)
            return
        print(f"prove {name}  {row['file']}:{row['line']}", flush=True)
        start = time.monotonic()
        log = folder / "eqy.log"
        with open(log, "w") as out:
            result = subprocess.run([eqy, "-f", "-d", "work", str(job.resolve())], cwd=folder, stdout=out,
                                    stderr=subprocess.STDOUT)
        passed = result.returncode == 0 and "DONE (PASS" in log.read_text()
        print(f"  {'PASS' if passed else 'FAIL'}  {name}  {time.monotonic() - start:.0f} s"
              f"{'' if passed else f'  (exit {result.returncode}, see {log})'}", flush=True)
        if not passed:
            failed.append(name)

    schedule = Schedule(slots, args.jobs)
    for job in jobs:
        schedule.add(lambda job=job: prove(job))
    schedule.run()

    print("PASS: mutants-eqy" if not failed else f"FAIL: mutants-eqy ({' '.join(failed)})")
    return 1 if failed else 0


def command_list(args):
    for path, number, text, control in unit_pool(unit_files(unit_name(args.unit)), args.since):
        print(f"{'control' if control else 'logic  '}  {path}:{number}  {text}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)

    draw = sub.add_parser("draw", help="draw a unit's share of lines and append rows")
    draw.add_argument("--unit", required=True)
    draw.add_argument("--since", metavar="BASE",
                      help="draw only from the lines that a git diff against BASE adds")
    draw.set_defaults(handler=command_draw)

    run = sub.add_parser("run", help="run the mutants of one unit or all")
    run.add_argument("--unit")
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run.add_argument("--min-timeout", type=int, default=120,
                     help="least wall-clock limit of one test run in seconds")
    run.add_argument("--record", action="store_true", help="write results back into the table")
    run.add_argument("--id", action="append", help="run only this row (may be given again)")
    run.add_argument("--uncommitted", action="store_true", help="also run rows not yet committed")
    run.set_defaults(handler=command_run)

    prune = sub.add_parser("prune", help="remove rows that do not build or lost their line")
    prune.set_defaults(handler=command_prune)

    prove = sub.add_parser("prove", help="run the eqy jobs of the equivalent mutants")
    prove.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    prove.set_defaults(handler=command_prove)

    listing = sub.add_parser("candidates", help="list a unit's candidate lines")
    listing.add_argument("--unit", required=True)
    listing.add_argument("--since", metavar="BASE", help="list only the lines added since BASE")
    listing.set_defaults(handler=command_list)

    args = parser.parse_args()
    sys.exit(args.handler(args))


if __name__ == "__main__":
    main()
