#!/usr/bin/env python3
"""Planted faults of the proof harnesses."""

import argparse
import os
import shutil
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutants import copy_tree  # noqa: E402
from slots import Schedule, Slots  # noqa: E402
from units import run_group  # noqa: E402

TABLE = Path("dv/formal/faults.tsv")
UNIT = "formal_harness"
WORK = Path(os.environ.get("BUILD", "build")) / "formal_faults"
COLUMNS = ["id", "file", "old", "new", "run", "message"]


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(2)


def read_table():
    if not TABLE.is_file():
        fail(f"{TABLE} not found")
    rows = []
    for number, raw in enumerate(TABLE.read_text().splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != len(COLUMNS):
            fail(f"{TABLE}:{number}: expected {len(COLUMNS)} tab-separated fields")
        if fields == COLUMNS:
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    if not rows:
        fail(f"{TABLE} lists no fault")
    return rows


def make_command(tree, runs, timeout, build="build", jobs=1):
    return [os.environ.get("MAKE", "make"), "-C", str(tree), "--no-print-directory", "test-unit",
            f"UNIT={UNIT}", f"RUNS={runs}", f"BUILD={build}", f"JOBS={jobs}", f"SIM_TIMEOUT={timeout}"]


def run_logged(command, log, timeout):
    """Run with the output in log; None on a time-out."""
    with open(log, "w") as out:
        return run_group(command, out, timeout)


def run_fault(row, timeout):
    """Apply one fault to a copy and judge its run."""
    copy = WORK / row["id"]
    log = WORK / f"{row['id']}.log"
    source = Path(row["file"])
    if not source.is_file():
        return "no-file", f"{source} not found"
    text = source.read_text()
    if text.count(row["old"]) != 1:
        return "no-apply", f"old text found {text.count(row['old'])} times in {source}"

    # Write the fault into a copy, never in place
    copy_tree(copy)
    (copy / source).write_text(text.replace(row["old"], row["new"]))

    code = run_logged(make_command(copy, row["run"], timeout), log, timeout * 4 + 120)
    if code is None:
        return "timeout", f"see {log}"
    run_log = copy / "build/test" / UNIT / f"{row['run']}.log"
    if not run_log.is_file():
        return "no-build", f"see {log}"
    if code == 0:
        return "missed", f"{row['run']} passed"
    if row["message"] not in run_log.read_text(errors="replace"):
        return "other-failure", f"{row['run']} failed without '{row['message']}', see {run_log}"
    shutil.rmtree(copy, ignore_errors=True)
    return "caught", row["message"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds per simulator run")
    args = parser.parse_args()

    rows = read_table()
    WORK.mkdir(parents=True, exist_ok=True)

    # The runs must pass on the unchanged tree, or a failure proves nothing.
    # They have a folder of their own, apart from that of make test.
    slots = Slots(args.jobs)
    runs = ",".join(sorted({row["run"] for row in rows}))
    print(f"baseline: {UNIT} runs {runs}", flush=True)
    code = run_logged(make_command(Path("."), runs, args.timeout, WORK / "baseline", args.jobs), WORK / "baseline.log",
                      args.timeout * 4 + 120)
    if code != 0:
        print((WORK / "baseline.log").read_text(errors="replace")[-3000:])
        print("FAIL: make formal-faults (the harness runs fail without a fault)")
        return 1

    start = time.monotonic()
    failed = []

    def one(row):
        status, detail = run_fault(row, args.timeout)
        mark = "PASS" if status == "caught" else "FAIL"
        print(f"  {mark}  {row['id']:<18} {row['file']} -> {row['run']}: {status} ({detail})", flush=True)
        if status != "caught":
            failed.append(row["id"])

    # Each fault runs in a slot of its own
    schedule = Schedule(slots, args.jobs)
    for row in rows:
        schedule.add(lambda row=row: one(row))
    schedule.run()

    seconds = time.monotonic() - start
    if failed:
        print(f"FAIL: make formal-faults ({len(failed)} of {len(rows)} not caught: {' '.join(sorted(failed))})")
        return 1
    print(f"PASS: make formal-faults ({len(rows)} faults caught in {seconds:.0f} s)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
